[tasks]
flop_d3
flop_d4
ram_d4
ram_d5
ram_d2

[options]
mode prove

[engines]
abc pdr

[script]
flop_d3: read_slang -D FORMAL -U SYNTHESIS -G DEPTH=3 -G WIDTH=2 -G DATA_W=2 --top gt_fifo_formal gt_pkg.sv gt_ram_1r1w.sv gt_fifo.sv gt_fifo_formal.sv
flop_d4: read_slang -D FORMAL -U SYNTHESIS -G DEPTH=4 -G WIDTH=2 -G DATA_W=2 --top gt_fifo_formal gt_pkg.sv gt_ram_1r1w.sv gt_fifo.sv gt_fifo_formal.sv
ram_d4: read_slang -D FORMAL -U SYNTHESIS -G DEPTH=4 -G WIDTH=1025 -G DATA_W=2 --top gt_fifo_formal gt_pkg.sv gt_ram_1r1w.sv gt_fifo.sv gt_fifo_formal.sv
ram_d5: read_slang -D FORMAL -U SYNTHESIS -G DEPTH=5 -G WIDTH=820 -G DATA_W=2 --top gt_fifo_formal gt_pkg.sv gt_ram_1r1w.sv gt_fifo.sv gt_fifo_formal.sv
ram_d2: read_slang -D FORMAL -U SYNTHESIS -G DEPTH=2 -G WIDTH=2049 -G DATA_W=2 --top gt_fifo_formal gt_pkg.sv gt_ram_1r1w.sv gt_fifo.sv gt_fifo_formal.sv
prep -top gt_fifo_formal

[files]
../../rtl/common/gt_pkg.sv
../../rtl/common/gt_ram_1r1w.sv
../../rtl/common/gt_fifo.sv
gt_fifo_formal.sv
