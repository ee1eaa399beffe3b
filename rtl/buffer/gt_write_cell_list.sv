// Long-frame cell list of a write lane

module gt_write_cell_list
  import gt_pkg::*;
#(
    parameter int LIST_DEPTH  = 64,
    parameter int FRAME_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Cells and ends of long frames, in write order
    input logic                     list_push,
    input logic [       CELL_W-1:0] push_cell,
    input logic                     frame_push,
    input logic [FRAME_CELLS_W-1:0] push_cells,
    input logic [       PORT_W-1:0] push_port,
    input logic [   BE_CLASS_W-1:0] push_cls,

    // Verdicts of long frames, in retirement order
    input logic long_verdict,
    input logic long_refused,

    // Room for one more beat after this clock
    output logic has_room,

    // Cells of refused frames
    output logic               release_valid,
    output logic  [CELL_W-1:0] release_cell,
    output acct_t              release_acct,
    input  logic               release_ready
);

  localparam int LIST_PTR_W = $clog2(LIST_DEPTH);
  localparam int LIST_CNT_W = $clog2(LIST_DEPTH + 1);
  localparam int FRAME_PTR_W = $clog2(FRAME_DEPTH);
  localparam int FRAME_CNT_W = $clog2(FRAME_DEPTH + 1);

  typedef struct packed {
    logic [FRAME_CELLS_W-1:0] cells;
    logic [PORT_W-1:0]        port;
    logic [BE_CLASS_W-1:0]    cls;
  } frame_entry_t;

  logic         [       CELL_W-1:0] list_cell         [ LIST_DEPTH];
  logic         [   LIST_PTR_W-1:0] list_wr_ptr;
  logic         [   LIST_PTR_W-1:0] list_rd_ptr;
  logic         [   LIST_CNT_W-1:0] list_count;
  logic         [   LIST_CNT_W-1:0] list_count_next;
  logic         [  FRAME_CELLS_W:0] list_pop_count;
  frame_entry_t                     frame_entry       [FRAME_DEPTH];
  logic         [  FRAME_PTR_W-1:0] frame_wr_ptr;
  logic         [  FRAME_PTR_W-1:0] frame_rd_ptr;
  logic         [  FRAME_CNT_W-1:0] frame_count;
  logic         [  FRAME_CNT_W-1:0] frame_count_next;
  logic         [              1:0] frame_pop;
  logic         [  FRAME_DEPTH-1:0] verdict_release;
  logic         [  FRAME_PTR_W-1:0] verdict_wr_ptr;
  logic         [  FRAME_CNT_W-1:0] verdict_count;
  logic                             releasing;
  logic         [FRAME_CELLS_W-1:0] release_left;
  logic                             release_start;
  logic                             release_active;
  logic         [FRAME_CELLS_W-1:0] release_remaining;
  frame_entry_t                     head_frame;
  logic         [FRAME_CELLS_W-1:0] second_cells;
  logic                             head_decided;
  logic                             second_accepted;

  // Look at the two oldest frames
  assign head_frame = frame_entry[frame_rd_ptr];
  assign second_cells = frame_entry[frame_rd_ptr+1'b1].cells;
  assign head_decided = (frame_count != '0) && (verdict_count != '0);
  assign second_accepted = (frame_count >= FRAME_CNT_W'(2)) && (verdict_count >= FRAME_CNT_W'(2)) &&
      !verdict_release[frame_rd_ptr+1'b1];

  // Release a refused frame from the clock its verdict is at the head
  assign release_start = !releasing && head_decided && verdict_release[frame_rd_ptr];
  assign release_active = releasing || release_start;
  assign release_remaining = releasing ? release_left : head_frame.cells;

  // Retire up to two accepted frames a clock, so the list catches up after a slow release
  always_comb begin
    list_pop_count = '0;
    frame_pop = '0;
    if (release_active) begin
      if (release_ready) begin
        list_pop_count = (FRAME_CELLS_W + 1)'(1);
        frame_pop = 2'(release_remaining == FRAME_CELLS_W'(1));
      end
    end else if (head_decided) begin
      if (second_accepted) begin
        list_pop_count = (FRAME_CELLS_W + 1)'(head_frame.cells) +
            (FRAME_CELLS_W + 1)'(second_cells);
        frame_pop = 2'd2;
      end else begin
        list_pop_count = (FRAME_CELLS_W + 1)'(head_frame.cells);
        frame_pop = 2'd1;
      end
    end
  end

  assign list_count_next = list_count + LIST_CNT_W'(list_push) - list_pop_count;
  assign frame_count_next = frame_count + FRAME_CNT_W'(frame_push) - FRAME_CNT_W'(frame_pop);
  assign has_room = (list_count_next <= LIST_CNT_W'(LIST_DEPTH - 2)) &&
      (frame_count_next <= FRAME_CNT_W'(FRAME_DEPTH - 2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_wr_ptr    <= '0;
      list_rd_ptr    <= '0;
      list_count     <= '0;
      frame_wr_ptr   <= '0;
      frame_rd_ptr   <= '0;
      frame_count    <= '0;
      verdict_wr_ptr <= '0;
      verdict_count  <= '0;
      releasing      <= 1'b0;
      release_left   <= '0;
    end else begin
      if (list_push) begin
        list_wr_ptr <= list_wr_ptr + 1'b1;
      end
      list_rd_ptr <= list_rd_ptr + LIST_PTR_W'(list_pop_count);
      list_count  <= list_count_next;
      if (frame_push) begin
        frame_wr_ptr <= frame_wr_ptr + 1'b1;
      end
      frame_rd_ptr <= frame_rd_ptr + FRAME_PTR_W'(frame_pop);
      frame_count  <= frame_count_next;
      if (long_verdict) begin
        verdict_wr_ptr <= verdict_wr_ptr + 1'b1;
      end
      verdict_count <= verdict_count + FRAME_CNT_W'(long_verdict) - FRAME_CNT_W'(frame_pop);

      // Step a release
      if (release_active) begin
        if (release_ready) begin
          release_left <= release_remaining - 1'b1;
          releasing    <= (release_remaining != FRAME_CELLS_W'(1));
        end else begin
          release_left <= release_remaining;
          releasing    <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_push) begin
      list_cell[list_wr_ptr] <= push_cell;
    end
    if (frame_push) begin
      frame_entry[frame_wr_ptr] <= '{cells: push_cells, port: push_port, cls: push_cls};
    end
    if (long_verdict) begin
      verdict_release[verdict_wr_ptr] <= long_refused;
    end
  end

  assign release_valid = release_active;
  assign release_cell  = list_cell[list_rd_ptr];
  assign release_acct  = '{kind: ACCT_INFLIGHT, port: head_frame.port, cls: head_frame.cls};

endmodule
