// Synchronous FIFO, flop and RAM-backed
rtl/common/gt_pkg.sv
rtl/common/gt_ram_1r1w.sv
rtl/common/gt_fifo.sv
rtl/checkers/gt_ram_checker.sv
rtl/checkers/gt_fifo_checker.sv
dv/common/tb_fifo_harness.sv
dv/common/tb_fifo.sv
