// PE regulator service slots

module gt_pe_service
  import gt_pkg::*;
#(
    parameter  int FLOWS       = FLOWS_PER_PIPE,
    localparam int FLOW_ADDR_W = (FLOWS > 1) ? $clog2(FLOWS) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // A frame takes the slot of this clock
    input  logic                          frame_slot,
    // Table access, held until acknowledged
    input  logic                          table_req,
    input  logic                          table_write,
    input  table_e                        table_sel,
    input  logic                          table_bank,
    input  logic        [FLOW_ADDR_W-1:0] table_flow,
    input  flow_entry_t                   table_contract,
    input  logic        [     PORT_W-1:0] table_port,
    output logic                          table_ack,
    // Service taking the slot of this clock
    output logic                          service_valid,
    output logic                          service_init,
    output logic                          service_table,
    output logic                          service_write,
    output table_e                        service_sel,
    output logic        [FLOW_ADDR_W-1:0] service_flow,
    output logic                          service_bank,
    output flow_entry_t                   service_contract,
    output logic        [     PORT_W-1:0] service_port,
    // Slot request to the pipe and table state
    output logic                          hold,
    output logic                          init_done
);

  // A hold 1,019 clocks after a service slot frees the slot five clocks later
  localparam int WAIT_W = 11;
  localparam logic [WAIT_W-1:0] HOLD_WAIT = WAIT_W'(1018);
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [FLOW_ADDR_W-1:0] LAST_FLOW = FLOW_ADDR_W'(FLOWS - 1);
  localparam int ACK_DELAY = RMW_LATENCY;

  logic                   init_active;
  logic [FLOW_ADDR_W-1:0] init_flow;
  logic [FLOW_ADDR_W-1:0] scrub_flow;
  logic                   table_busy;
  logic                   table_pending;
  logic                   table_turn;
  logic                   slot_free;
  logic                   take_init;
  logic                   take_table;
  logic                   take_scrub;
  logic [     WAIT_W-1:0] since_service;
  logic [  ACK_DELAY-1:0] ack_delay;

  // Pick the service of a free slot: the sweep, then a table access and the scrubber in turn
  assign slot_free = rst_n && !frame_slot;
  assign table_pending = table_req && !table_busy && !init_active;
  assign take_init = slot_free && init_active;
  assign take_table = slot_free && !init_active && table_pending && table_turn;
  assign take_scrub = slot_free && !init_active && !take_table;

  assign service_valid = take_init || take_table || take_scrub;
  assign service_init = take_init;
  assign service_table = take_table;
  assign service_write = take_table && table_write;
  assign service_sel = table_sel;
  assign service_bank = table_bank;
  assign service_contract = take_init ? '0 : table_contract;
  assign service_port = take_init ? '0 : table_port;

  // Choose the flow without the frame test, because it feeds the table read addresses
  always_comb begin
    if (init_active) begin
      service_flow = init_flow;
    end else if (table_pending && table_turn) begin
      service_flow = table_flow;
    end else begin
      service_flow = scrub_flow;
    end
  end

  // Sweep every flow once after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_flow   <= '0;
      init_done   <= 1'b0;
    end else if (take_init) begin
      init_flow <= init_flow + 1'b1;
      if (init_flow == LAST_FLOW) begin
        init_active <= 1'b0;
        init_done   <= 1'b1;
      end
    end
  end

  // Step the scrubber through the flows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_flow <= '0;
    end else if (take_scrub) begin
      scrub_flow <= (scrub_flow == LAST_FLOW) ? '0 : scrub_flow + 1'b1;
    end
  end

  // Hold a table access until its acknowledge, and alternate with the scrubber
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
      table_turn <= 1'b1;
      ack_delay  <= '0;
    end else begin
      if (take_table) begin
        table_busy <= 1'b1;
      end else if (table_ack) begin
        table_busy <= 1'b0;
      end
      if (take_table) begin
        table_turn <= 1'b0;
      end else if (take_scrub) begin
        table_turn <= 1'b1;
      end
      ack_delay <= {ack_delay[ACK_DELAY-2:0], take_table};
    end
  end

  assign table_ack = rst_n && ack_delay[ACK_DELAY-1];

  // Count clocks since the last service slot and ask for a free one in time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_service <= '0;
    end else if (service_valid) begin
      since_service <= '0;
    end else if (since_service != WAIT_MAX) begin
      since_service <= since_service + 1'b1;
    end
  end

  assign hold = rst_n && init_done && (since_service == HOLD_WAIT);

endmodule
