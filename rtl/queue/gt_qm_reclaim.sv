// Reclaim engine: drop lists to the buffer manager

module gt_qm_reclaim
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Drop lists
    input  desc_t [NUM_PORTS-1:0]              tail_head,
    input  logic  [NUM_PORTS-1:0]              tail_valid,
    input  logic  [NUM_PORTS-1:0]              chain_any,
    input  logic  [NUM_PORTS-1:0][BLOCK_W-1:0] list_block,
    input  logic  [NUM_PORTS-1:0][INDEX_W-1:0] list_index,
    output logic  [NUM_PORTS-1:0]              stage_take,
    output logic  [NUM_PORTS-1:0]              pop,
    output logic  [NUM_PORTS-1:0]              pop_tail,
    output desc_t [NUM_PORTS-1:0]              pop_desc,

    // Block reads of the drop lists' chains
    output logic   [NUM_PORTS-1:0]              read_req,
    output logic   [NUM_PORTS-1:0][BLOCK_W-1:0] read_block,
    input  logic   [NUM_PORTS-1:0]              read_grant,
    input  logic   [NUM_PORTS-1:0]              land_valid,
    input  block_t                              land_data,

    gt_reclaim_if.queue reclaim,

    output logic               reclaim_valid,
    output logic [ PORT_W-1:0] reclaim_port,
    output logic [  LEN_W-1:0] reclaim_bytes
);

  localparam int RECLAIM_W = PORT_W + DESC_W;

  logic   [NUM_PORTS-1:0]              inflight_q;
  logic   [NUM_PORTS-1:0]              stage_valid_q;
  block_t [NUM_PORTS-1:0]              stage_q;
  logic   [NUM_PORTS-1:0][ FILL_W-1:0] stage_rd_q;
  logic   [NUM_PORTS-1:0]              offer;
  logic                                pick_any;
  logic   [NUM_PORTS-1:0]              pick;
  logic   [   PORT_W-1:0]              pick_port;
  logic                                room;
  logic   [RECLAIM_W-1:0]              fifo_in;
  logic   [RECLAIM_W-1:0]              fifo_out;
  desc_t                               out_desc;
  // The buffer's ready gives its room, so the count is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [          1:0]              fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // Stage the list's next chain block, starting at its read index
    assign read_req[p] = chain_any[p] && !stage_valid_q[p] && !inflight_q[p];
    assign read_block[p] = list_block[p];
    assign stage_take[p] = land_valid[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight_q[p] <= 1'b0;
        stage_valid_q[p] <= 1'b0;
      end else begin
        if (read_grant[p]) begin
          inflight_q[p] <= 1'b1;
        end
        if (land_valid[p]) begin
          inflight_q[p] <= 1'b0;
          stage_valid_q[p] <= 1'b1;
          stage_q[p] <= land_data;
          stage_rd_q[p] <= FILL_W'(list_index[p]);
        end else if (pop[p] && !pop_tail[p]) begin
          stage_rd_q[p] <= stage_rd_q[p] + 1'b1;
          if (stage_rd_q[p] == FILL_W'(BLOCK_DESCS - 1)) begin
            stage_valid_q[p] <= 1'b0;
          end
        end
      end
    end

    // Offer the staged block first, then the tail block once the chain is used up
    assign offer[p] = stage_valid_q[p] || (tail_valid[p] && !inflight_q[p]);
    assign pop[p] = pick[p];
    assign pop_tail[p] = !stage_valid_q[p];
    assign pop_desc[p] = stage_valid_q[p] ? stage_q[p][stage_rd_q[p][INDEX_W-1:0]] : tail_head[p];
  end

  // Take one frame a clock over the ports into a two-entry buffer, so ready reaches no list
  gt_qm_rr_arbiter #(
      .NUM(NUM_PORTS)
  ) u_reclaim_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(offer & {NUM_PORTS{room}}),
      .advance(1'b1),
      .grant_valid(pick_any),
      .grant(pick),
      .grant_index(pick_port)
  );

  assign fifo_in = {pick_port, pop_desc[pick_port]};

  gt_fifo #(
      .WIDTH(RECLAIM_W),
      .DEPTH(2)
  ) u_reclaim_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pick_any),
      .push_ready(room),
      .push_data(fifo_in),
      .pop_valid(reclaim.valid),
      .pop_ready(reclaim.ready),
      .pop_data(fifo_out),
      .count(fifo_count)
  );

  assign {reclaim_port, out_desc} = fifo_out;
  assign reclaim.port = reclaim_port;
  assign reclaim.desc = out_desc;
  assign reclaim_valid = reclaim.valid && reclaim.ready;
  assign reclaim_bytes = out_desc.length;

endmodule
