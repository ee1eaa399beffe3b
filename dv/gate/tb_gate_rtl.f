// Top-level testbench on the layout build's RTL, with the unknown-value watch
-f dv/top/tb_top_layout.f
dv/gate/gt_gate_x_watch.sv
dv/gate/gt_gate_x_bind.sv
