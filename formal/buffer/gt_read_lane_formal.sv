// Read lane proof harness: the lane never reads the position its group is written at, nor in reset

module gt_read_lane_formal
  import gt_pkg::*;
#(
    parameter int LANE    = 0,
    parameter int NUM_CTX = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           init_done,
    input logic                                           commit_valid,
    input commit_t                                        commit_in,
    input logic    [BEATS_PER_CELL-1:0][BEAT_STORE_W-1:0] read_code,
    input logic    [        CELL_W-1:0]                   link_read_cell,
    input logic                                           link_read_fatal,
    input logic                                           discard_ready,
    input logic                                           free_ready,
    input logic                                           out_ready
);

  logic [3:0] phase;
  logic commit_ready;
  logic [BEATS_PER_CELL-1:0] read_valid;
  logic [BEATS_PER_CELL-1:0][ROW_W-1:0] read_row;
  logic link_read_valid;
  logic [ROW_W-1:0] link_read_row;
  logic discard_valid;
  desc_t discard_desc;
  acct_t discard_acct;
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  acct_t free_acct;
  logic ecc_corrected;
  logic ecc_uncorrectable;

  gt_egress_if egress (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign egress.ready = out_ready;

  // Count the rotation as the buffer manager does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  gt_read_lane #(
      .LANE(LANE),
      .NUM_CTX(NUM_CTX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .init_done(init_done),
      .commit_valid(commit_valid),
      .commit_in(commit_in),
      .commit_ready(commit_ready),
      .read_valid(read_valid),
      .read_row(read_row),
      .read_code(read_code),
      .link_read_valid(link_read_valid),
      .link_read_row(link_read_row),
      .link_read_cell(link_read_cell),
      .link_read_fatal(link_read_fatal),
      .discard_valid(discard_valid),
      .discard_desc(discard_desc),
      .discard_acct(discard_acct),
      .discard_ready(discard_ready),
      .free_valid(free_valid),
      .free_cell(free_cell),
      .free_acct(free_acct),
      .free_ready(free_ready),
      .egress(egress),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable)
  );

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The write lane owns the position phase mod 4 of the same group on every clock
  always_comb begin
    if (rst_n && started) begin
      assert (!read_valid[phase[1:0]]);
    end
  end

  // Ask no read from the second clock of a reset on
  logic reset_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  always_comb begin
    if (started && !rst_n && reset_q) begin
      assert ((read_valid == '0) && !link_read_valid);
    end
  end
`endif

endmodule
