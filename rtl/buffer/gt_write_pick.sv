// Short-frame pick of a write lane

module gt_write_pick
  import gt_pkg::*;
#(
    parameter  int COUNT_W = 8,
    localparam int SLOT_W  = $clog2(STAGE_FRAMES)
) (
    input logic clk,
    input logic rst_n,

    // Slot planned this clock
    input logic [      3:0] slot_phase,
    input logic [POS_W-1:0] slot_pos,

    // Staged frames
    input logic [STAGE_FRAMES-1:0]              slot_valid,
    input logic [STAGE_FRAMES-1:0]              slot_decided,
    input logic [STAGE_FRAMES-1:0]              slot_admit,
    input logic [STAGE_FRAMES-1:0]              slot_last,
    input logic [STAGE_FRAMES-1:0]              slot_long,
    input logic [STAGE_FRAMES-1:0]              slot_done,
    input logic [STAGE_FRAMES-1:0]              slot_forced,
    input logic [STAGE_FRAMES-1:0][COUNT_W-1:0] slot_beats,
    input logic [      SLOT_W-1:0]              head_slot,

    // Verdict of the oldest undecided frame
    input logic              verdict_valid,
    input logic [SLOT_W-1:0] verdict_slot,
    input qid_t              verdict_queue,

    // Pick and start
    output logic [STAGE_FRAMES-1:0] refused,
    output logic                    pick_found,
    output logic [      SLOT_W-1:0] pick,
    input  logic                    start_short
);

  localparam int HISTORY = 3;

  // Start phases of a queue's last short frames, newest first
  typedef struct packed {
    logic [HISTORY-1:0]      valid;
    logic [HISTORY-1:0][3:0] phase;
  } history_t;

  logic     [  NUM_QUEUES-1:0][HISTORY-1:0]      queue_valid;
  logic     [  NUM_QUEUES-1:0][HISTORY-1:0][3:0] queue_phase;
  qid_t     [STAGE_FRAMES-1:0]                   slot_queue;
  history_t [STAGE_FRAMES-1:0]                   slot_history;
  logic     [STAGE_FRAMES-1:0]                   fits;
  logic     [STAGE_FRAMES-1:0]                   short_ready;
  logic     [STAGE_FRAMES-1:0]                   rotated;
  qid_t                                          start_queue;
  logic     [             3:0]                   next_phase;
  logic     [  NUM_QUEUES-1:0]                   queue_hit_older;
  logic     [  NUM_QUEUES-1:0]                   queue_hit;
  logic                                          start_hit;
  logic     [STAGE_FRAMES-1:0]                   history_hit;
  logic     [STAGE_FRAMES-1:0]                   history_hit_next;
  history_t                                      start_history;

  // Decide which decided short frames may start in this slot
  always_comb begin
    for (int e = 0; e < STAGE_FRAMES; e++) begin
      logic is_short;
      is_short = slot_last[e] && !slot_long[e];
      fits[e] = (32'(slot_pos) + 32'(slot_beats[e]) <= BEATS_PER_CELL);
      refused[e] = fits[e] && history_hit[e];
      short_ready[e] = slot_valid[e] && slot_decided[e] && slot_admit[e] && is_short &&
          !slot_done[e] && fits[e] &&
          (!history_hit[e] || slot_forced[e]);
    end
  end

  // Pick the oldest ready short frame, counting from the oldest unwritten frame
  always_comb begin
    rotated = (short_ready >> head_slot) | (short_ready << (STAGE_FRAMES - 32'(head_slot)));
    pick_found = 1'b0;
    pick = '0;
    for (int e = STAGE_FRAMES - 1; e >= 0; e--) begin
      if (rotated[e]) begin
        pick_found = 1'b1;
        pick = SLOT_W'(e) + head_slot;
      end
    end
  end

  // Pass the new start phase into the queue's history
  assign start_queue = slot_queue[pick];
  always_comb begin
    start_history.valid = {queue_valid[start_queue][HISTORY-2:0], 1'b1};
    start_history.phase = {queue_phase[start_queue][HISTORY-2:0], slot_phase};
  end

  // Match every history against the next slot's phase a clock ahead, since the phase only counts
  // up. The newest entry of a start history is this slot's phase, so it never matches the next.
  assign next_phase = slot_phase + 1'b1;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_hit_older[q] = 1'b0;
      for (int h = 0; h < HISTORY - 1; h++) begin
        if (queue_valid[q][h] && (queue_phase[q][h] == next_phase)) begin
          queue_hit_older[q] = 1'b1;
        end
      end
      queue_hit[q] = queue_hit_older[q] ||
          (queue_valid[q][HISTORY-1] && (queue_phase[q][HISTORY-1] == next_phase));
    end
  end

  assign start_hit = queue_hit_older[start_queue];

  always_comb begin
    for (int e = 0; e < STAGE_FRAMES; e++) begin
      history_hit_next[e] = 1'b0;
      for (int h = 0; h < HISTORY; h++) begin
        if (slot_history[e].valid[h] && (slot_history[e].phase[h] == next_phase)) begin
          history_hit_next[e] = 1'b1;
        end
      end
      if (start_short && slot_decided[e] && (slot_queue[e] == start_queue)) begin
        history_hit_next[e] = start_hit;
      end
    end
    if (verdict_valid) begin
      if (start_short && (start_queue == verdict_queue)) begin
        history_hit_next[verdict_slot] = start_hit;
      end else begin
        history_hit_next[verdict_slot] = queue_hit[verdict_queue];
      end
    end
  end

  // The match is not reset. It is wrong for one clock after reset, when the phase restarts, and
  // that is harmless because no frame is decided then.
  always_ff @(posedge clk) begin
    history_hit <= history_hit_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid <= '0;
    end else if (start_short) begin
      queue_valid[start_queue] <= start_history.valid;
    end
  end

  // Copy the history into every decided frame of the queue
  always_ff @(posedge clk) begin
    if (start_short) begin
      queue_phase[start_queue] <= start_history.phase;
      for (int e = 0; e < STAGE_FRAMES; e++) begin
        if (slot_decided[e] && (slot_queue[e] == start_queue)) begin
          slot_history[e] <= start_history;
        end
      end
    end
    if (verdict_valid) begin
      slot_queue[verdict_slot] <= verdict_queue;
      if (start_short && (start_queue == verdict_queue)) begin
        slot_history[verdict_slot] <= start_history;
      end else begin
        slot_history[verdict_slot] <= '{
            valid: queue_valid[verdict_queue],
            phase: queue_phase[verdict_queue]
        };
      end
    end
  end

endmodule
