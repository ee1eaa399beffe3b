// Over-contract counters of one pipe's PE flows

module gt_flow_counters
  import gt_pkg::*;
#(
    parameter  int FLOWS       = FLOWS_PER_PIPE,
    localparam int FLOW_ADDR_W = (FLOWS > 1) ? $clog2(FLOWS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Over-contract drops, at most one a clock
    input logic                   drop_valid,
    input logic [FLOW_ADDR_W-1:0] drop_flow,

    // Counter reads, answered on the next clock, as 0 for a read issued during the sweep
    input  logic                   read_valid,
    input  logic [FLOW_ADDR_W-1:0] read_flow,
    output logic [  COUNTER_W-1:0] read_data,

    output logic init_done
);

  localparam int HALF_W = COUNTER_W / 2;

  // Count in flight: (high + carry) x 2^32 + low. The carry of the low half is added to the
  // high half one stage later, so no stage holds a 64-bit carry chain.
  typedef struct packed {
    logic [HALF_W-1:0] high;
    logic              carry;
    logic [HALF_W-1:0] low;
  } partial_t;

  // Initialization sweep
  logic     [FLOW_ADDR_W-1:0] sweep_flow;

  // Stage 1: the RAM is read
  logic                       take_valid;
  logic     [FLOW_ADDR_W-1:0] take_flow;

  // Stage 2: the newest count is chosen
  logic                       pick_valid;
  logic     [FLOW_ADDR_W-1:0] pick_flow;
  logic                       pick_after_low;
  logic                       pick_after_high;
  logic                       pick_after_write;
  logic     [  COUNTER_W-1:0] pick_written;
  logic     [  COUNTER_W-1:0] pick_ram;
  partial_t                   pick_count;

  // Stage 3: the low half is incremented
  logic                       low_valid;
  logic     [FLOW_ADDR_W-1:0] low_flow;
  partial_t                   low_count;
  partial_t                   low_next;

  // Stage 4: the carry is added to the high half and the count written
  logic                       high_valid;
  logic     [FLOW_ADDR_W-1:0] high_flow;
  partial_t                   high_count;
  logic     [  COUNTER_W-1:0] high_next;

  // RAM ports
  logic                       write_valid;
  logic     [FLOW_ADDR_W-1:0] write_flow;
  logic     [  COUNTER_W-1:0] write_data;
  logic                       read_live;
  logic     [  COUNTER_W-1:0] mirror_data;

  // Sweep every counter to zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_flow <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      sweep_flow <= sweep_flow + 1'b1;
      if (sweep_flow == FLOW_ADDR_W'(FLOWS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
      pick_valid <= 1'b0;
      low_valid  <= 1'b0;
      high_valid <= 1'b0;
    end else begin
      take_valid <= drop_valid && init_done;
      pick_valid <= take_valid;
      low_valid  <= pick_valid;
      high_valid <= low_valid;
    end
  end

  always_ff @(posedge clk) begin
    take_flow <= drop_flow;
    pick_flow <= take_flow;
    low_flow  <= pick_flow;
    high_flow <= low_flow;
  end

  // Note which older drops of the same flow the RAM read misses
  always_ff @(posedge clk) begin
    pick_after_low   <= pick_valid && (pick_flow == take_flow);
    pick_after_high  <= low_valid && (low_flow == take_flow);
    pick_after_write <= high_valid && (high_flow == take_flow);
    pick_written     <= high_next;
  end

  // Take the newest count: the drop one stage ahead, two ahead, the one written with the read,
  // or the RAM word
  always_comb begin
    if (pick_after_low) begin
      pick_count = low_next;
    end else if (pick_after_high) begin
      pick_count = high_count;
    end else if (pick_after_write) begin
      pick_count = '{
          high: pick_written[COUNTER_W-1:HALF_W],
          carry: 1'b0,
          low: pick_written[HALF_W-1:0]
      };
    end else begin
      pick_count = '{high: pick_ram[COUNTER_W-1:HALF_W], carry: 1'b0, low: pick_ram[HALF_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    low_count <= pick_count;
  end

  // Increment the low half and keep its carry. Two carries never meet in flight, because a
  // second one needs 2^32 more drops.
  assign low_next = '{
          high: low_count.high,
          carry: low_count.carry || (&low_count.low),
          low: low_count.low + 1'b1
      };

  always_ff @(posedge clk) begin
    high_count <= low_next;
  end

  // Add the carry to the high half
  assign high_next   = {high_count.high + HALF_W'(high_count.carry), high_count.low};

  // Write the sweep's zeros, else the new count, to the counters and their mirror
  assign write_valid = !init_done || high_valid;
  assign write_flow  = init_done ? high_flow : sweep_flow;
  assign write_data  = init_done ? high_next : '0;

  gt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(COUNTER_W)
  ) u_counters (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_flow),
      .wr_data(write_data),
      .rd_en  (take_valid),
      .rd_addr(take_flow),
      .rd_data(pick_ram)
  );

  // Serve reads from a mirror, so a read never takes a slot from the drops
  gt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(COUNTER_W)
  ) u_mirror (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_flow),
      .wr_data(write_data),
      .rd_en  (read_valid),
      .rd_addr(read_flow),
      .rd_data(mirror_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_live <= 1'b0;
    end else begin
      read_live <= init_done;
    end
  end

  assign read_data = read_live ? mirror_data : '0;

endmodule
