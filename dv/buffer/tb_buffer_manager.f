// Buffer manager unit testbench
-f rtl/gt_tcqf.f
-f rtl/gt_checkers.f
+incdir+dv/buffer
dv/buffer/bm_tb_pkg.sv
dv/buffer/tb_buffer_manager.sv
