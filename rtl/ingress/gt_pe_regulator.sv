// DetNet-PE regulator of one pipe

module gt_pe_regulator
  import gt_pkg::*;
#(
    parameter  int PIPE        = 0,
    parameter  int FLOWS       = FLOWS_PER_PIPE,
    localparam int FLOW_ADDR_W = (FLOWS > 1) ? $clog2(FLOWS) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
           gt_parse_if.mon         parse,
           gt_cfg_if.unit          cfg,
           gt_cycle_if.user        cycle,
           gt_table_if.table_owner flow_table,
           gt_decision_if.mapper   outcome,
    output logic                   hold,
    output logic                   init_done
);

  // Counter slots: one per boundary count mod 8, tagged with the next 9 bits of the count
  localparam int SLOTS = MAX_N;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int EPOCH_W = 9;
  localparam int COUNT_W = SLOT_W + EPOCH_W;

  typedef struct packed {
    logic [EPOCH_W-1:0]        epoch;
    logic [BUDGET_BYTES_W-1:0] bytes;
    logic [BUDGET_CELLS_W-1:0] cells;
  } slot_t;
  typedef slot_t [SLOTS-1:0] counter_word_t;
  localparam int COUNTER_WORD_W = $bits(counter_word_t);
  localparam int CONTRACT_W = $bits(flow_entry_t);

  localparam int BEATS_W = LEN_W - 6 + 1;
  localparam int REMAIN_BYTES_W = BUDGET_BYTES_W + 1;
  localparam int REMAIN_CELLS_W = BUDGET_CELLS_W + 1;

  // Frame as it moves down the pipeline
  typedef struct packed {
    logic [PORT_W-1:0]        port;
    logic [IF_W-1:0]          iface;
    logic [FLOW_W-1:0] flow;
    logic [LEN_W-1:0]         length;
    tag_loc_t                 tag_loc;
    drop_reason_e             parse_drop;
    logic                     wrong_pipe;
    logic                     running;
    logic [FRAME_CELLS_W-1:0] cells;
  } frame_t;

  // Transmit cycle and PE window of the frame's port at the decision point
  typedef struct packed {
    logic               bank;
    logic [CYCLE_W-1:0] current;
    logic [N_W-1:0]     n;
    logic [COUNT_W-1:0] bcount;
    logic [CYCLE_W-1:0] dmin;
    logic [CYCLE_W-1:0] lookahead;
  } window_t;

  // Cycle broadcast and PE windows, one clock late to line up with the parser
  logic          [     NUM_PORTS-1:0]                              seen_running;
  logic          [     NUM_PORTS-1:0][   CYCLE_W-1:0]              seen_cycle;
  logic          [     NUM_PORTS-1:0][       N_W-1:0]              seen_n;
  logic          [     NUM_PORTS-1:0]                              seen_bank;
  logic          [     NUM_PORTS-1:0][   COUNT_W-1:0]              seen_bcount;
  logic          [     NUM_PORTS-1:0][           1:0][CYCLE_W-1:0] seen_dmin;
  logic          [     NUM_PORTS-1:0][           1:0][CYCLE_W-1:0] seen_lookahead;
  logic          [               2:0][ NUM_PORTS-1:0][COUNT_W-1:0] bcount_history;

  // Stage 0
  frame_t                                                          p0;
  window_t                                                         p0_window;
  logic                                                            p0_valid;
  logic          [       BEATS_W-1:0]                              p0_beats;

  // Stage 1
  logic                                                            p1_valid;
  frame_t                                                          p1;
  window_t                                                         p1_window;
  logic          [       CYCLE_W-1:0]                              p1_last;
  logic          [         SLOTS-1:0][   CYCLE_W-1:0]              p1_offset;
  logic          [         SLOTS-1:0]                              p1_allowed;
  logic          [         SLOTS-1:0][   EPOCH_W-1:0]              p1_epoch;
  logic          [         SLOTS-1:0][   CYCLE_W-1:0]              p1_out_cycle;
  logic          [         SLOTS-1:0][     SLOTS-1:0]              p1_before;

  // Stage 2: the slot
  logic                                                            p2_valid;
  frame_t                                                          p2;
  logic                                                            p2_bank;
  logic          [         SLOTS-1:0]                              p2_allowed;
  logic          [         SLOTS-1:0][   EPOCH_W-1:0]              p2_epoch;
  logic          [         SLOTS-1:0][   CYCLE_W-1:0]              p2_out_cycle;
  logic          [         SLOTS-1:0][     SLOTS-1:0]              p2_before;
  logic                                                            slot_valid;
  logic          [   FLOW_ADDR_W-1:0]                              slot_flow;

  // Service slots
  logic                                                            service_valid;
  logic                                                            service_init;
  logic                                                            service_table;
  logic                                                            service_write;
  table_e                                                          service_sel;
  logic          [   FLOW_ADDR_W-1:0]                              service_flow;
  logic                                                            service_bank;
  flow_entry_t                                                     service_contract;
  logic          [        PORT_W-1:0]                              service_port;
  flow_entry_t                                                     table_contract;
  logic                                                            contract_write;
  logic                                                            binding_write;
  logic          [               1:0]                              contract_bank_write;

  // Stage 3
  logic                                                            p3_valid;
  frame_t                                                          p3;
  logic                                                            p3_bank;
  logic                                                            p3_service;
  logic                                                            p3_clear;
  logic                                                            p3_table;
  table_e                                                          p3_sel;
  logic                                                            p3_table_bank;
  logic          [        PORT_W-1:0]                              p3_new_port;
  logic          [         SLOTS-1:0]                              p3_allowed;
  logic          [         SLOTS-1:0][   EPOCH_W-1:0]              p3_epoch;
  logic          [         SLOTS-1:0][   CYCLE_W-1:0]              p3_out_cycle;
  logic          [         SLOTS-1:0][     SLOTS-1:0]              p3_before;
  logic          [               1:0][CONTRACT_W-1:0]              contract_data;
  logic          [        PORT_W-1:0]                              binding_data;
  flow_entry_t                                                     p3_contract;
  logic          [        PORT_W-1:0]                              service_bound;
  logic          [       COUNT_W-1:0]                              service_bcount;
  logic          [         SLOTS-1:0][   EPOCH_W-1:0]              service_epoch;
  logic          [              63:0]                              table_read;

  // Stage 4: placement and charge
  logic                                                            p4_valid;
  frame_t                                                          p4;
  logic                                                            p4_clear;
  logic                                                            p4_port_ok;
  logic                                                            p4_write;
  logic          [         SLOTS-1:0]                              p4_allowed;
  logic          [         SLOTS-1:0][   EPOCH_W-1:0]              p4_epoch;
  logic          [         SLOTS-1:0][   CYCLE_W-1:0]              p4_out_cycle;
  logic          [         SLOTS-1:0][     SLOTS-1:0]              p4_before;
  logic          [REMAIN_BYTES_W-1:0]                              p4_remain_bytes;
  logic          [REMAIN_CELLS_W-1:0]                              p4_remain_cells;
  logic                                                            p4_room;

  // Counter access
  counter_word_t                                                   counter_rsp_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                            counter_rsp_valid;
  logic                                                            counter_req_ready;
  logic          [   FLOW_ADDR_W-1:0]                              counter_rsp_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                            counter_wr_valid;
  counter_word_t                                                   counter_wr_data;
  logic          [         SLOTS-1:0]                              slot_live;
  logic          [         SLOTS-1:0]                              slot_fits;
  logic          [         SLOTS-1:0]                              candidate;
  logic          [         SLOTS-1:0]                              chosen;
  logic                                                            placed;
  logic                                                            eligible;
  logic                                                            charge;
  logic          [       CYCLE_W-1:0]                              chosen_cycle;
  logic          [         TAG_W-1:0]                              chosen_tag;
  drop_reason_e                                                    p4_drop;

  // Sample every port's transmit cycle and PE window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_running <= '0;
    end else begin
      seen_running <= cycle.running;
    end
  end

  always_ff @(posedge clk) begin
    seen_cycle <= cycle.cycle_id;
    seen_n     <= cycle.n;
    seen_bank  <= cycle.bank;
    for (int port = 0; port < NUM_PORTS; port++) begin
      seen_bcount[port] <= cycle.bcount[port][COUNT_W-1:0];
      for (int bank = 0; bank < 2; bank++) begin
        seen_dmin[port][bank]      <= cfg.port_cfg[port][bank].pe_dmin;
        seen_lookahead[port][bank] <= cfg.port_cfg[port][bank].pe_lookahead;
      end
    end
  end

  // Keep older counts, so a service slot sees the count a frame in its place would
  always_ff @(posedge clk) begin
    bcount_history[0] <= seen_bcount;
    bcount_history[1] <= bcount_history[0];
    bcount_history[2] <= bcount_history[1];
  end

  // Stage 0: take the port's cycle and window at the decision point
  assign p0_valid = parse.valid && (parse.result.cls == CLASS_PE);
  assign p0_beats = BEATS_W'(((LEN_W + 1)'(parse.result.length) + (LEN_W + 1)'(BEAT_BYTES - 1)) >> 6);

  always_comb begin
    p0.port = parse.result.port;
    p0.iface = parse.result.iface;
    p0.flow = parse.result.flow;
    p0.length = parse.result.length;
    p0.tag_loc = parse.result.tag_loc;
    p0.parse_drop = parse.result.drop;
    p0.wrong_pipe = cfg.global_cfg.iface_pipe[parse.result.iface] != PIPE_W'(PIPE);
    p0.running = seen_running[parse.result.port];
    // Charge the cells the length alone gives: one for a short frame, else ceil((B + 3) / 4)
    p0.cells = (p0_beats <= BEATS_W'(3)) ? FRAME_CELLS_W'(1)
             : FRAME_CELLS_W'((p0_beats + BEATS_W'(2 * BEATS_PER_CELL - 2)) >> 2);

    p0_window.bank = seen_bank[parse.result.port];
    p0_window.current = seen_cycle[parse.result.port];
    p0_window.n = seen_n[parse.result.port];
    p0_window.bcount = seen_bcount[parse.result.port];
    p0_window.dmin = seen_dmin[parse.result.port][p0_window.bank];
    p0_window.lookahead = seen_lookahead[parse.result.port][p0_window.bank];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      p1_valid <= p0_valid;
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1        <= p0;
    p1_window <= p0_window;
  end

  // Stage 1: offset, window, epoch and outgoing cycle of every slot
  always_comb begin
    if (p1_window.n > N_W'(MAX_N)) begin
      p1_last = CYCLE_W'(MAX_N - 1);
    end else if (p1_window.n == '0) begin
      p1_last = '0;
    end else begin
      p1_last = CYCLE_W'(p1_window.n - 1'b1);
    end
    if (p1_window.lookahead < p1_last) begin
      p1_last = p1_window.lookahead;
    end

    for (int slot = 0; slot < SLOTS; slot++) begin
      p1_offset[slot] = CYCLE_W'(slot) - p1_window.bcount[SLOT_W-1:0];
      p1_allowed[slot] = (p1_offset[slot] >= p1_window.dmin) && (p1_offset[slot] <= p1_last);
      p1_epoch[slot] = p1_window.bcount[COUNT_W-1:SLOT_W]
                     + EPOCH_W'(CYCLE_W'(slot) < p1_window.bcount[SLOT_W-1:0]);
      p1_out_cycle[slot] = out_cycle(p1_window.current, p1_offset[slot], p1_window.n);
    end

    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        p1_before[slot][other] = p1_offset[other] < p1_offset[slot];
      end
    end
  end

  // Return (current + offset) mod n, for offsets below n
  function automatic logic [CYCLE_W-1:0] out_cycle(
      input logic [CYCLE_W-1:0] current, input logic [CYCLE_W-1:0] offset, input logic [N_W-1:0] n);
    logic [N_W-1:0] sum;
    sum = N_W'(current) + N_W'(offset);
    if (sum >= n) begin
      sum = sum - n;
    end
    return CYCLE_W'(sum);
  endfunction

  always_ff @(posedge clk) begin
    p2           <= p1;
    p2_bank      <= p1_window.bank;
    p2_allowed   <= p1_allowed;
    p2_epoch     <= p1_epoch;
    p2_out_cycle <= p1_out_cycle;
    p2_before    <= p1_before;
  end

  // Stage 2: a frame takes the slot, or a service does
  gt_pe_service #(
      .FLOWS(FLOWS)
  ) u_service (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_slot      (p2_valid),
      .table_req       (flow_table.req),
      .table_write     (flow_table.write),
      .table_sel       (flow_table.table_sel),
      .table_bank      (flow_table.bank),
      .table_flow      (flow_table.addr[FLOW_ADDR_W-1:0]),
      .table_contract  (table_contract),
      .table_port      (flow_table.wdata[PORT_W-1:0]),
      .table_ack       (flow_table.ack),
      .service_valid   (service_valid),
      .service_init    (service_init),
      .service_table   (service_table),
      .service_write   (service_write),
      .service_sel     (service_sel),
      .service_flow    (service_flow),
      .service_bank    (service_bank),
      .service_contract(service_contract),
      .service_port    (service_port),
      .hold            (hold),
      .init_done       (init_done)
  );

  assign table_contract = flow_entry_t'(flow_table.wdata[CONTRACT_W-1:0]);
  assign slot_valid = p2_valid || service_valid;
  assign slot_flow = p2_valid ? p2.flow[FLOW_ADDR_W-1:0] : service_flow;

  // Write contracts and bindings in their own slot, so frames see them in slot order
  assign contract_write = service_init || (service_write && (service_sel == TBL_FLOW));
  assign binding_write = service_init || (service_write && (service_sel == TBL_FLOW_PORT));

  for (genvar bank = 0; bank < 2; bank++) begin : g_contract
    assign contract_bank_write[bank] = contract_write
                                     && (service_init || (service_bank == 1'(bank)));

    gt_ram_1r1w #(
        .DEPTH(FLOWS),
        .WIDTH(CONTRACT_W)
    ) u_contracts (
        .clk    (clk),
        .wr_en  (contract_bank_write[bank]),
        .wr_addr(service_flow),
        .wr_data(service_contract),
        .rd_en  (slot_valid),
        .rd_addr(slot_flow),
        .rd_data(contract_data[bank])
    );
  end

  gt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(PORT_W)
  ) u_bindings (
      .clk    (clk),
      .wr_en  (binding_write),
      .wr_addr(service_flow),
      .wr_data(service_port),
      .rd_en  (slot_valid),
      .rd_addr(slot_flow),
      .rd_data(binding_data)
  );

  // The table port of the pipeline stays idle, because table accesses take user slots
  /* verilator lint_off UNUSEDSIGNAL */
  logic          counter_cfg_ack;
  counter_word_t counter_cfg_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  gt_rmw_pipe #(
      .DEPTH(FLOWS),
      .WIDTH(COUNTER_WORD_W),
      .STEAL_AFTER(1023)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(slot_valid),
      .req_ready(counter_req_ready),
      .req_addr (slot_flow),
      .rsp_valid(counter_rsp_valid),
      .rsp_addr (counter_rsp_addr),
      .rsp_data (counter_rsp_data),
      .wr_valid (counter_wr_valid),
      .wr_data  (counter_wr_data),
      .cfg_req  (1'b0),
      .cfg_we   (1'b0),
      .cfg_addr ('0),
      .cfg_wdata('0),
      .cfg_ack  (counter_cfg_ack),
      .cfg_rdata(counter_cfg_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_valid   <= 1'b0;
      p3_service <= 1'b0;
      p3_table   <= 1'b0;
    end else begin
      p3_valid   <= p2_valid;
      p3_service <= service_valid;
      p3_table   <= service_table;
    end
  end

  always_ff @(posedge clk) begin
    p3            <= p2;
    p3_bank       <= p2_bank;
    p3_allowed    <= p2_allowed;
    p3_epoch      <= p2_epoch;
    p3_out_cycle  <= p2_out_cycle;
    p3_before     <= p2_before;
    p3_clear      <= binding_write;
    p3_sel        <= service_sel;
    p3_table_bank <= service_bank;
    p3_new_port   <= service_port;
  end

  // Stage 3: room left in the contract, and the window of a service slot
  assign p3_contract = flow_entry_t'(contract_data[p3_bank]);
  assign service_bound = p3_clear ? p3_new_port : binding_data;
  assign service_bcount = bcount_history[2][service_bound];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      service_epoch[slot] = service_bcount[COUNT_W-1:SLOT_W]
                          + EPOCH_W'(CYCLE_W'(slot) < service_bcount[SLOT_W-1:0]);
    end
  end

  always_comb begin
    table_read = '0;
    if (p3_sel == TBL_FLOW) begin
      table_read[CONTRACT_W-1:0] = contract_data[p3_table_bank];
    end else if (p3_sel == TBL_FLOW_PORT) begin
      table_read[PORT_W-1:0] = binding_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p4_valid <= 1'b0;
      p4_write <= 1'b0;
    end else begin
      p4_valid <= p3_valid;
      p4_write <= p3_service || (p3_valid && (p3.parse_drop == DROP_NONE) && !p3.wrong_pipe
                  && (binding_data == p3.port) && p3.running);
    end
  end

  always_ff @(posedge clk) begin
    p4 <= p3;
    p4_clear <= p3_clear;
    p4_port_ok <= binding_data == p3.port;
    p4_allowed <= p3_service ? '0 : p3_allowed;
    p4_epoch <= p3_service ? service_epoch : p3_epoch;
    p4_out_cycle <= p3_out_cycle;
    p4_before <= p3_before;
    p4_remain_bytes <= REMAIN_BYTES_W'(p3_contract.contract_bytes) - REMAIN_BYTES_W'(p3.length);
    p4_remain_cells <= REMAIN_CELLS_W'(p3_contract.contract_cells) - REMAIN_CELLS_W'(p3.cells);
  end

  // Return table reads with the acknowledge
  always_ff @(posedge clk) begin
    if (p3_table) begin
      flow_table.rdata <= table_read;
    end
  end

  // Stage 4: test every slot at once, then take the earliest offset that fits
  assign p4_room = !p4_remain_bytes[REMAIN_BYTES_W-1] && !p4_remain_cells[REMAIN_CELLS_W-1];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_live[slot] = !p4_clear && (counter_rsp_data[slot].epoch == p4_epoch[slot]);
      slot_fits[slot] = p4_room && (!slot_live[slot]
                      || ((REMAIN_BYTES_W'(counter_rsp_data[slot].bytes) <= p4_remain_bytes)
                      && (REMAIN_CELLS_W'(counter_rsp_data[slot].cells) <= p4_remain_cells)));
    end
  end

  assign candidate = slot_fits & p4_allowed;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      chosen[slot] = candidate[slot] && ((candidate & p4_before[slot]) == '0);
    end
  end

  assign placed = candidate != '0;
  assign eligible = p4_valid && (p4.parse_drop == DROP_NONE) && !p4.wrong_pipe && p4_port_ok
                  && p4.running;
  assign charge = eligible && placed;

  // Rewrite every slot for the window: keep live counts, clear the rest, add the frame.
  // A chosen slot implies a placement, so the charge test leaves the wide OR out of this path.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      counter_wr_data[slot].epoch = p4_epoch[slot];
      if (eligible && chosen[slot]) begin
        counter_wr_data[slot].bytes = slot_live[slot]
            ? counter_rsp_data[slot].bytes + BUDGET_BYTES_W'(p4.length)
            : BUDGET_BYTES_W'(p4.length);
        counter_wr_data[slot].cells = slot_live[slot]
            ? counter_rsp_data[slot].cells + BUDGET_CELLS_W'(p4.cells)
            : BUDGET_CELLS_W'(p4.cells);
      end else begin
        counter_wr_data[slot].bytes = slot_live[slot] ? counter_rsp_data[slot].bytes : '0;
        counter_wr_data[slot].cells = slot_live[slot] ? counter_rsp_data[slot].cells : '0;
      end
    end
  end

  // Write back every frame that reached placement, charged or not, and every service slot.
  // The enable comes straight from a register, because it fans out to the forwarding select
  // and every macro of the table.
  assign counter_wr_valid = p4_write;

  always_comb begin
    chosen_cycle = '0;
    chosen_tag   = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (chosen[slot]) begin
        chosen_cycle = chosen_cycle | p4_out_cycle[slot];
        chosen_tag   = chosen_tag | {p4_epoch[slot][0], SLOT_W'(slot)};
      end
    end
  end

  // Pick the drop reason of highest priority
  always_comb begin
    if (p4.parse_drop != DROP_NONE) begin
      p4_drop = p4.parse_drop;
    end else if (p4.wrong_pipe) begin
      p4_drop = DROP_IF_WRONG_PIPE;
    end else if (!p4_port_ok) begin
      p4_drop = DROP_FLOW_PORT;
    end else if (!p4.running) begin
      p4_drop = DROP_PORT_DISABLED;
    end else if (!placed) begin
      p4_drop = DROP_OVER_CONTRACT;
    end else begin
      p4_drop = DROP_NONE;
    end
  end

  // Register the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outcome.valid <= 1'b0;
    end else begin
      outcome.valid <= p4_valid;
    end
  end

  always_ff @(posedge clk) begin
    outcome.decision.port    <= p4.port;
    outcome.decision.iface   <= p4.iface;
    outcome.decision.flow    <= p4.flow;
    outcome.decision.detnet  <= 1'b1;
    outcome.decision.index   <= charge ? chosen_cycle : '0;
    outcome.decision.tag     <= charge ? chosen_tag : '0;
    outcome.decision.length  <= p4.length;
    outcome.decision.tag_loc <= p4.tag_loc;
    outcome.decision.drop    <= p4_drop;
  end

endmodule
