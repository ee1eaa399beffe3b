// Queue manager error reporting and injection

module gt_qm_errors
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Injection request from the configuration
    input logic     inject_valid,
    input mem_sel_e inject_mem,
    input logic     inject_double,

    // Injection into the block store's RAMs, armed there
    output logic inject_block,
    output logic inject_writeback,

    // Injection into the head RAMs: the lowest port that writes once armed
    input  logic [NUM_PORTS-1:0] head_wr_any,
    output logic [NUM_PORTS-1:0] head_inject_take,
    output logic                 head_inject_double,

    // Errors found by the block store and the head RAMs
    input logic                 store_single,
    input logic                 store_double,
    input logic [NUM_PORTS-1:0] head_single,
    input logic [NUM_PORTS-1:0] head_double,
    input logic                 store_overflow,
    input logic                 free_overrun,

    // Health outputs of the queue manager
    output logic tail_overflow,
    output logic block_overrun,
    output logic ecc_single,
    output logic ecc_double,
    output logic fatal
);

  logic head_inject_q;
  logic fatal_q;

  // Pass block RAM and write-back requests on
  assign inject_block = inject_valid && (inject_mem == MEM_BLOCK);
  assign inject_writeback = inject_valid && (inject_mem == MEM_WRITEBACK);

  // Arm head RAM injection until the next clock that writes a head RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_inject_q      <= 1'b0;
      head_inject_double <= 1'b0;
    end else if (inject_valid && (inject_mem == MEM_HEAD)) begin
      head_inject_q      <= 1'b1;
      head_inject_double <= inject_double;
    end else if (|head_wr_any) begin
      head_inject_q <= 1'b0;
    end
  end

  // Take the lowest port that writes
  always_comb begin
    logic found;
    found = 1'b0;
    head_inject_take = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (head_inject_q && head_wr_any[p] && !found) begin
        head_inject_take[p] = 1'b1;
        found = 1'b1;
      end
    end
  end

  // Merge the error events of all RAMs
  assign ecc_single = store_single || (|head_single);
  assign ecc_double = store_double || (|head_double);

  // Hold the fatal state until reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (ecc_double || free_overrun) begin
      fatal_q <= 1'b1;
    end
  end

  assign tail_overflow = store_overflow;
  assign block_overrun = free_overrun;
  assign fatal = fatal_q;

endmodule
