// Enqueue requests from admission

// Same-clock requests into one queue are taken in pipe order. There is no ready.
interface gt_enq_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic  [NUM_PIPES-1:0] valid;
  qid_t  [NUM_PIPES-1:0] qid;
  desc_t [NUM_PIPES-1:0] desc;

  modport admission(output valid, output qid, output desc);
  modport queue(input valid, input qid, input desc);
  modport mon(input valid, input qid, input desc);
endinterface
