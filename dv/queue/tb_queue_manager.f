// Queue manager unit testbench
-f rtl/gt_tcqf.f
-f rtl/gt_checkers.f
dv/queue/tb_queue_manager.sv
