// Ingress pipe handshake testbench
-f rtl/gt_tcqf.f
-f rtl/gt_checkers.f
dv/pipe/tb_pipe_hold.sv
