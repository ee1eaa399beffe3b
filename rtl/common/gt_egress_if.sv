// Read data of one port towards its rewriter

// meta is valid with the first beat and held to the last. error marks an uncorrectable beat.
interface gt_egress_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic               valid;
  logic               ready;
  logic [DATA_W-1:0]  data;
  logic [KEEP_W-1:0]  keep;
  logic               last;
  logic               error;
  egress_meta_t       meta;

  modport buffer(output valid, output data, output keep, output last, output error, output meta, input ready);
  modport rewriter(input valid, input data, input keep, input last, input error, input meta, output ready);
  modport mon(input valid, input ready, input data, input keep, input last, input error, input meta);
endinterface
