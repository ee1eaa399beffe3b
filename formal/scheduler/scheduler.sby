[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc boolector

[script]
read_slang -D FORMAL -U SYNTHESIS --top gt_egress_scheduler_formal gt_pkg.sv gt_timer_if.sv gt_queue_port_if.sv gt_commit_if.sv gt_cycle_if.sv gt_cfg_if.sv gt_depart_if.sv gt_port_stat_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_egress_tx_model_free.sv gt_egress_pkg.sv gt_egress_dwrr.sv gt_egress_boundary.sv gt_egress_commit.sv gt_egress_scheduler.sv gt_egress_scheduler_formal.sv
prep -top gt_egress_scheduler_formal
setundef -undriven -anyseq

[files]
../../rtl/common/gt_pkg.sv
../../rtl/common/gt_timer_if.sv
../../rtl/common/gt_queue_port_if.sv
../../rtl/common/gt_commit_if.sv
../../rtl/common/gt_cycle_if.sv
../../rtl/common/gt_cfg_if.sv
../../rtl/common/gt_depart_if.sv
../../rtl/common/gt_port_stat_if.sv
../../rtl/common/gt_ram_1r1w.sv
../../rtl/common/gt_fifo.sv
../../rtl/egress/gt_egress_pkg.sv
../../rtl/egress/gt_egress_dwrr.sv
../../rtl/egress/gt_egress_boundary.sv
../../rtl/egress/gt_egress_commit.sv
../../rtl/egress/gt_egress_scheduler.sv
gt_egress_tx_model_free.sv
gt_egress_scheduler_formal.sv
