[tasks]
d4_steal2
d4_steal0
d8_steal3

[options]
mode prove

[engines]
abc pdr

[script]
d4_steal2: read_slang -D FORMAL -U SYNTHESIS -G DEPTH=4 -G WIDTH=2 -G STEAL_AFTER=2 --top gt_rmw_pipe_formal gt_pkg.sv gt_ram_1r1w.sv gt_rmw_pipe.sv gt_rmw_pipe_formal.sv
d4_steal0: read_slang -D FORMAL -U SYNTHESIS -G DEPTH=4 -G WIDTH=2 -G STEAL_AFTER=0 --top gt_rmw_pipe_formal gt_pkg.sv gt_ram_1r1w.sv gt_rmw_pipe.sv gt_rmw_pipe_formal.sv
d8_steal3: read_slang -D FORMAL -U SYNTHESIS -G DEPTH=8 -G WIDTH=3 -G STEAL_AFTER=3 --top gt_rmw_pipe_formal gt_pkg.sv gt_ram_1r1w.sv gt_rmw_pipe.sv gt_rmw_pipe_formal.sv
prep -top gt_rmw_pipe_formal

[files]
../../rtl/common/gt_pkg.sv
../../rtl/common/gt_ram_1r1w.sv
../../rtl/common/gt_rmw_pipe.sv
gt_rmw_pipe_formal.sv
