// Admission enqueue delay

module gt_admission_enqueue
  import gt_pkg::*;
  import gt_admission_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gt_store_if.admission store,
    gt_enq_if.admission enq,
    input logic [NUM_PIPES-1:0] s2_admit_q,
    input decision_t [NUM_PIPES-1:0] s2_dec_q,
    input logic [NUM_PIPES-1:0][ACCT_W-1:0] s2_cells_q,
    output logic [NUM_PIPES-1:0] enq_due,
    output logic [NUM_PIPES-1:0] place_held,
    output logic [NUM_PIPES-1:0] place_ready,
    output acct_value_t [NUM_PIPES-1:0] excess_q,
    output logic [NUM_PIPES-1:0] excess_shared_q,
    output logic [NUM_PIPES-1:0][NUM_PORTS-1:0] excess_reserve_hot_q,
    output logic [NUM_PIPES-1:0][NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] excess_class_hot_q
);

  localparam int ENQ_WAIT = LAT_ENQUEUE - LAT_DECISION - 2;
  localparam int ENQ_RING = 128;
  localparam int ENQ_RING_W = $clog2(ENQ_RING);
  localparam int PLACE_DEPTH = 128;

  // Enqueue delay and placement records
  typedef struct packed {
    qid_t                     qid;
    logic [LEN_W-1:0]         length;
    logic [TAG_W-1:0]         tag;
    tag_loc_t                 tag_loc;
    logic                     detnet;
    logic [FRAME_CELLS_W-1:0] cells;
  } hold_t;

  logic        [ENQ_RING_W-1:0]                              enq_time;
  logic        [ENQ_RING_W-1:0]                              due_index;
  logic        [ NUM_PIPES-1:0][               ENQ_RING-1:0] enq_due_q;
  hold_t       [ NUM_PIPES-1:0]                              hold_in;
  hold_t       [ NUM_PIPES-1:0]                              hold_out;
  logic        [ NUM_PIPES-1:0]                              enq_fire;
  wframe_t     [ NUM_PIPES-1:0]                              place_head;
  acct_value_t [ NUM_PIPES-1:0]                              excess;

  // Records held per lane, seen only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ NUM_PIPES-1:0][$clog2(PLACE_DEPTH + 1)-1:0] place_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold each admitted frame for ENQ_WAIT clocks in a ring indexed by time, all lanes in one word
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_hold
    assign hold_in[k] = '{
            qid: '{
                port: s2_dec_q[k].port,
                best_effort: !s2_dec_q[k].detnet,
                index: s2_dec_q[k].index
            },
            length: s2_dec_q[k].length,
            tag: s2_dec_q[k].tag,
            tag_loc: s2_dec_q[k].tag_loc,
            detnet: s2_dec_q[k].detnet,
            cells: FRAME_CELLS_W'(s2_cells_q[k])
        };
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_time  <= '0;
      enq_due_q <= '0;
    end else begin
      enq_time <= enq_time + 1'b1;
      for (int k = 0; k < NUM_PIPES; k++) begin
        enq_due_q[k][enq_time] <= s2_admit_q[k];
      end
    end
  end

  assign due_index = enq_time - ENQ_RING_W'(ENQ_WAIT);

  gt_ram_1r1w #(
      .DEPTH(ENQ_RING),
      .WIDTH(NUM_PIPES * $bits(hold_t))
  ) u_hold (
      .clk(clk),
      .wr_en(rst_n),
      .wr_addr(enq_time),
      .wr_data(hold_in),
      .rd_en(rst_n),
      .rd_addr(due_index + 1'b1),
      .rd_data(hold_out)
  );

  // Pair each due enqueue with the oldest placement record of its lane
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_place
    gt_fifo #(
        .WIDTH($bits(wframe_t)),
        .DEPTH(PLACE_DEPTH)
    ) u_place (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(store.place_valid[k] && !store.place_release[k]),
        .push_ready(place_ready[k]),
        .push_data(store.place[k]),
        .pop_valid(place_held[k]),
        .pop_ready(enq_due[k]),
        .pop_data(place_head[k]),
        .count(place_count[k])
    );

    assign enq_due[k] = enq_due_q[k][due_index];
    assign enq_fire[k] = enq_due[k] && place_held[k];
    assign excess[k] = enq_fire[k] ? $signed(
        ACCT_W'(hold_out[k].cells) - ACCT_W'(place_head[k].cells)
    ) : '0;
  end

  // Register the cells each enqueue gives back, with the account they return from
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excess_q <= '0;
    end else begin
      excess_q <= excess;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_PIPES; k++) begin
      excess_shared_q[k] <= !hold_out[k].detnet;
      for (int p = 0; p < NUM_PORTS; p++) begin
        excess_reserve_hot_q[k][p] <= hold_out[k].detnet && (hold_out[k].qid.port == PORT_W'(p));
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          excess_class_hot_q[k][p][b] <= !hold_out[k].detnet &&
              (hold_out[k].qid.port == PORT_W'(p)) && (hold_out[k].qid.index == BE_CLASS_W'(b));
        end
      end
    end
  end

  // Present enqueues and the queue of each verdict
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_out
    assign enq.valid[k] = enq_fire[k];
    assign enq.qid[k] = hold_out[k].qid;
    assign enq.desc[k] = '{
            head_cell: place_head[k].head_cell,
            start_pos: place_head[k].start_pos,
            first_beats_m1: place_head[k].first_beats_m1,
            cells: place_head[k].cells,
            length: hold_out[k].length,
            tag: hold_out[k].tag,
            tag_loc: hold_out[k].tag_loc,
            detnet: hold_out[k].detnet
        };
    assign store.verdict_queue[k] = hold_in[k].qid;
  end

endmodule
