// Per-flow counter checks

module gt_flow_counters_checker
  import gt_pkg::*;
#(
    parameter int FLOWS       = FLOWS_PER_PIPE,
    parameter int FLOW_ADDR_W = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_done,
    input logic                   drop_valid,
    input logic [FLOW_ADDR_W-1:0] drop_flow,
    input logic                   write_valid,
    input logic [FLOW_ADDR_W-1:0] write_flow,
    input logic [  COUNTER_W-1:0] write_data,
    input logic                   low_valid,
    input logic                   low_carry,
    input logic                   low_wrap,
    input logic                   pick_valid,
    input logic                   pick_after_low,
    input logic                   pick_after_high,
    input logic                   pick_after_write,
    input logic                   read_valid,
    input logic [FLOW_ADDR_W-1:0] read_flow,
    input logic [  COUNTER_W-1:0] read_data
);

  // A drop is written four clocks after it is taken
  localparam int WRITE_CLOCKS = 4;

  typedef struct packed {
    logic                         valid;
    logic [FLOW_ADDR_W-1:0] flow;
    logic [COUNTER_W-1:0]         count;
  } expect_t;

  // Counts kept apart from the design, zero after the sweep
  logic    [COUNTER_W-1:0] counted       [       FLOWS];
  logic    [COUNTER_W-1:0] written       [       FLOWS];
  expect_t                 expected      [WRITE_CLOCKS];
  logic                    taken;
  logic                    swept;
  logic                    read_known;
  logic    [COUNTER_W-1:0] read_expected;

  assign taken = drop_valid && init_done;

  // Count every drop taken, in arrival order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int flow = 0; flow < FLOWS; flow ++) begin
        counted[flow] <= '0;
      end
      expected <= '{default: '0};
    end else begin
      if (taken) begin
        counted[drop_flow] <= counted[drop_flow] + 1'b1;
      end
      expected[0] <= '{valid: taken, flow : drop_flow, count: counted[drop_flow] + 1'b1};
      for (int stage = 1; stage < WRITE_CLOCKS; stage++) begin
        expected[stage] <= expected[stage-1];
      end
    end
  end

  // Keep what the RAMs hold once the sweep has ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swept <= 1'b0;
      for (int flow = 0; flow < FLOWS; flow ++) begin
        written[flow] <= '0;
      end
    end else begin
      swept <= init_done;
      if (init_done && write_valid) begin
        written[write_flow] <= write_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_known <= 1'b0;
    end else begin
      read_known <= read_valid && swept;
    end
    read_expected <= written[read_flow];
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_done, drop_valid, write_valid, read_valid}
  ))
  else $error("flow counter control unknown");

  // Drops arrive only once the counters are swept, because the pipes are held until then
  a_drop_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> init_done)
  else $error("over-contract drop during the counter sweep");

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) |-> !init_done [* FLOWS] ##1 init_done)
  else $error("counter sweep did not take %0d clocks", FLOWS);

  // Every drop is written once, at its own latency, with the count of all drops of its flow
  // so far, also when drops of one flow come on consecutive clocks
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |->
      write_valid == expected[WRITE_CLOCKS-1].valid)
  else $error("counter write without its drop, or a drop not written");

  a_write_flow :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && write_valid |->
      write_flow == expected[WRITE_CLOCKS-1].flow)
  else
    $error(
        "counter of flow %0d written for a drop of flow %0d",
        $sampled(
            write_flow
        ),
        $sampled(
            expected[WRITE_CLOCKS-1].flow
        )
    );

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && write_valid |->
      write_data == expected[WRITE_CLOCKS-1].count)
  else
    $error(
        "flow %0d counter written %0d, %0d drops taken",
        $sampled(
            write_flow
        ),
        $sampled(
            write_data
        ),
        $sampled(
            expected[WRITE_CLOCKS-1].count
        )
    );

  // The sweep writes zeros only
  a_sweep_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> write_valid && (write_data == '0))
  else $error("counter sweep wrote %h", $sampled(write_data));

  // A low half that wraps finds no carry left in flight
  a_one_carry :
  assert property (@(posedge clk) disable iff (!rst_n) low_valid |-> !(low_carry && low_wrap))
  else $error("two carries of one flow in flight");

  // A read returns the count last written
  a_read_latest :
  assert property (@(posedge clk) disable iff (!rst_n) read_known |-> read_data == read_expected)
  else
    $error("flow counter read %h, last written %h", $sampled(read_data), $sampled(read_expected));

  // Forwarding from each older stage
  c_after_low :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid && pick_after_low);

  c_after_high :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid && pick_after_high && !pick_after_low);

  c_after_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick_after_write && !pick_after_high && !pick_after_low);

  c_carry :
  cover property (@(posedge clk) disable iff (!rst_n) low_valid && low_wrap);

endmodule

// The MPLS-only build has no per-flow counters to bind to
`ifndef GT_MPLS_ONLY
bind gt_flow_counters gt_flow_counters_checker #(
    .FLOWS      (FLOWS),
    .FLOW_ADDR_W(FLOW_ADDR_W)
) u_flow_counters_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .drop_valid      (drop_valid),
    .drop_flow       (drop_flow),
    .write_valid     (write_valid),
    .write_flow      (write_flow),
    .write_data      (write_data),
    .low_valid       (low_valid),
    .low_carry       (low_count.carry),
    .low_wrap        (&low_count.low),
    .pick_valid      (pick_valid),
    .pick_after_low  (pick_after_low),
    .pick_after_high (pick_after_high),
    .pick_after_write(pick_after_write),
    .read_valid      (read_valid),
    .read_flow       (read_flow),
    .read_data       (read_data)
);
`endif
