-f dv/top/tb_top.f
dv/top/gt_tb_idle_monitor.sv
