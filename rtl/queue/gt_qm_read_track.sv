// Block read issue and landing tags

module gt_qm_read_track
  import gt_pkg::*;
  import gt_qm_pkg::*;
#(
    localparam int QUEUE_INDEX_W = $clog2(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    // Grant of the read arbiter
    input logic                     grant_valid,
    input logic                     grant_queue,
    input logic [QUEUE_INDEX_W-1:0] grant_index,

    // Block numbers of the readers, taken the clock after the grant
    input logic [NUM_QUEUES-1:0][  GEN_W-1:0] gen,
    input logic [NUM_QUEUES-1:0][BLOCK_W-1:0] fetch_block,
    input logic [ NUM_PORTS-1:0][BLOCK_W-1:0] reclaim_read_block,
    input logic [ NUM_PORTS-1:0][BLOCK_W-1:0] merge_read_block,

    // Read towards the block store
    output logic               issue_valid,
    output logic [BLOCK_W-1:0] issue_block,

    // Landing of the read three clocks later, and the port of a queue read a clock ahead
    output logic                     land_queue,
    output logic [QUEUE_INDEX_W-1:0] land_index,
    output logic [        GEN_W-1:0] land_gen,
    output logic [    NUM_PORTS-1:0] land_next,
    output logic [  NUM_READERS-1:0] land_reader
);

  localparam int READER_W = $clog2(NUM_READERS);

  logic                                        issue_queue_q;
  logic [QUEUE_INDEX_W-1:0]                    issue_index_q;
  logic [        GEN_W-1:0]                    issue_gen_q;
  logic [              2:0]                    tag_valid_q;
  logic [              2:0]                    tag_queue_q;
  logic [              2:0][QUEUE_INDEX_W-1:0] tag_index_q;
  logic [              2:0][        GEN_W-1:0] tag_gen_q;

  // Register the grant, and take the block number from the state of the next clock, where a
  // landing of the clock before has moved the fetch block on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    issue_queue_q <= grant_queue;
    issue_index_q <= grant_index;
    issue_gen_q   <= gen[grant_index];
  end

  always_comb begin
    issue_block = fetch_block[issue_index_q];
    if (!issue_queue_q) begin
      if (int'(issue_index_q) < NUM_PORTS) begin
        issue_block = reclaim_read_block[issue_index_q[PORT_W-1:0]];
      end else begin
        issue_block = merge_read_block[issue_index_q[PORT_W-1:0]];
      end
    end
  end

  // Follow each read to its landing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[1:0], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_queue_q <= {tag_queue_q[1:0], issue_queue_q};
    tag_index_q <= {tag_index_q[1:0], issue_index_q};
    tag_gen_q   <= {tag_gen_q[1:0], issue_gen_q};
  end

  assign land_queue = tag_valid_q[2] && tag_queue_q[2];
  assign land_index = tag_index_q[2];
  assign land_gen   = tag_gen_q[2];

  always_comb begin
    land_next   = '0;
    land_reader = '0;
    if (tag_valid_q[1] && tag_queue_q[1]) begin
      land_next[tag_index_q[1][QUEUE_INDEX_W-1-:PORT_W]] = 1'b1;
    end
    if (tag_valid_q[2] && !tag_queue_q[2]) begin
      land_reader[tag_index_q[2][READER_W-1:0]] = 1'b1;
    end
  end

endmodule
