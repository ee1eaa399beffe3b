// Top-level testbench on the layout build
+define+GT_LAYOUT_BUILD
-f dv/top/tb_top.f
