// PE regulator unit testbench

module tb_pe_regulator;
  import gt_pkg::*;

`ifdef TB_PE_SMALL
  localparam int FLOWS = 16;
`else
  localparam int FLOWS = FLOWS_PER_PIPE;
`endif
  localparam int PIPE = 1;
  localparam int HIST = 32;
  localparam int MAX_SENDERS = 64;
  localparam longint COUNT_BIT = 64'd1 << 40;

  // Clock, reset and interfaces
  logic clk;
  logic rst_n;
  logic hold;
  logic init_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gt_parse_if parse_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cycle_if cycle_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_table_if table_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_decision_if decision_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  gt_pe_regulator #(
      .PIPE (PIPE),
      .FLOWS(FLOWS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .parse     (parse_bus),
      .cfg       (cfg_bus),
      .cycle     (cycle_bus),
      .flow_table(table_bus),
      .outcome   (decision_bus),
      .hold      (hold),
      .init_done (init_done)
  );

  // Frames and what the testbench knew of them
  typedef struct {
    int           last_clock;
    int           port;
    int           iface;
    int flow;
    int           length;
    class_e       cls;
    drop_reason_e parse_drop;
    tag_loc_t     tag_loc;
  } frame_t;

  typedef struct {
    bit     running;
    int     cycle_id;
    longint bcount;
    int     n;
    bit     bank;
    int     dmin;
    int     lookahead;
  } port_state_t;

  typedef struct {
    bit       write;
    table_e   sel;
    bit       bank;
    int flow;
    longint   bytes;
    longint   cells;
    int       port;
  } table_op_t;

  // Senders: each offers frames of one flow no more often than its period
  typedef struct {
    bit active;
    int flow;
    int port;
    bit any_port;
    int iface;
    int length_min;
    int length_max;
    int period;
    int parse_drop_percent;
    int next_clock;
    bit protect;
    bit urgent;
  } sender_t;

  // Test controls
  string       test_name;
  int          seed;
  int          clock_count;
  int          checks;
  int          errors;
  sender_t     senders         [     MAX_SENDERS];
  int          num_senders;
  int          boundary_period [       NUM_PORTS];
  int          next_boundary   [       NUM_PORTS];
  bit          port_running    [       NUM_PORTS];
  int          port_n          [       NUM_PORTS];
  bit          port_bank       [       NUM_PORTS];
  int          port_cycle      [       NUM_PORTS];
  longint      port_bcount     [       NUM_PORTS];
  int          cfg_dmin        [       NUM_PORTS] [        2];
  int          cfg_lookahead   [       NUM_PORTS] [        2];
  int          iface_pipe      [         NUM_IFS];
  bit          swap_pending    [       NUM_PORTS];
  int          swap_new_n      [       NUM_PORTS];

  // Port state and interface binding seen on each clock
  port_state_t state_history   [            HIST] [NUM_PORTS];
  int          pipe_history    [            HIST] [  NUM_IFS];

  // Frames in flight
  bit          offer_valid;
  frame_t      offer;
  int          offer_from;
  int          last_accept;
  frame_t      to_parse        [               $];
  frame_t      to_decide       [               $];
  table_op_t   table_ops       [               $];
  bit          table_active;
  table_op_t   table_current;
  int          table_wait;

  // Model: contracts, bindings and counters by full boundary count
  longint      model_bytes     [               2] [    FLOWS];
  longint      model_cells     [               2] [    FLOWS];
  int          model_port      [           FLOWS];
  int          model_generation[           FLOWS];
  longint      used_bytes      [longint];
  longint      used_cells      [longint];

  // Statistics of the run
  int          placed_count;
  int          drop_count      [NUM_DROP_REASONS];
  int          flow_placed     [           FLOWS];
  int          flow_dropped    [           FLOWS];
  int          flow_max_offset [           FLOWS];
  int          table_reads;
  int          table_writes;
  int          hold_count;
  int          other_percent;
  int          edge_frames;
  int          edge_placed;

  function automatic int beats_of(input int length);
    return (length + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int cells_of(input int length);
    int beats;
    beats = beats_of(length);
    return (beats <= 3) ? 1 : (beats + 2 * BEATS_PER_CELL - 2) / BEATS_PER_CELL;
  endfunction

  function automatic longint counter_key(input int flow, input longint count);
    return (longint'(flow) * 1024 + longint'(model_generation[flow] % 1024)) * COUNT_BIT + count;
  endfunction

  // Reset the model as the regulator's sweep leaves its tables
  function automatic void model_reset();
    for (int flow = 0; flow < FLOWS; flow ++) begin
      model_bytes[0][flow] = 0;
      model_bytes[1][flow] = 0;
      model_cells[0][flow] = 0;
      model_cells[1][flow] = 0;
      model_port[flow] = 0;
      model_generation[flow]++;
    end
    used_bytes.delete();
    used_cells.delete();
  endfunction

  // Decide one frame from the port state at its decision point
  function automatic void model_decide(input frame_t frame, output drop_reason_e drop,
                                       output int index, output int tag, output int offset);
    port_state_t state;
    int          flow;
    int          length;
    int          cells;
    int          last;
    longint      key;
    longint      contract_bytes;
    longint      contract_cells;

    state = state_history[(frame.last_clock+2)%HIST][frame.port];
    flow = frame.flow % FLOWS;
    length = frame.length;
    cells = cells_of(length);
    index = 0;
    tag = 0;
    offset = -1;

    if (frame.parse_drop != DROP_NONE) begin
      drop = frame.parse_drop;
      return;
    end
    if (pipe_history[(frame.last_clock+3)%HIST][frame.iface] != PIPE) begin
      drop = DROP_IF_WRONG_PIPE;
      return;
    end
    if (model_port[flow] != frame.port) begin
      drop = DROP_FLOW_PORT;
      return;
    end
    if (!state.running) begin
      drop = DROP_PORT_DISABLED;
      return;
    end

    contract_bytes = model_bytes[state.bank][flow];
    contract_cells = model_cells[state.bank][flow];
    last = (state.lookahead < state.n - 1) ? state.lookahead : state.n - 1;
    for (int k = state.dmin; k <= last; k++) begin
      key = counter_key(flow, state.bcount + longint'(k));
      if (!used_bytes.exists(key)) begin
        used_bytes[key] = 0;
        used_cells[key] = 0;
      end
      if ((used_bytes[key] + longint'(length) <= contract_bytes)
          && (used_cells[key] + longint'(cells) <= contract_cells)) begin
        used_bytes[key] += longint'(length);
        used_cells[key] += longint'(cells);
        drop = DROP_NONE;
        index = (state.cycle_id + k) % state.n;
        tag = int'((state.bcount + longint'(k)) % 16);
        offset = k;
        return;
      end
    end
    drop = DROP_OVER_CONTRACT;
  endfunction

  // Apply a table access at its acknowledge, or check what it read
  function automatic void model_table(input table_op_t op, input logic [63:0] rdata);
    int          flow;
    logic [63:0] expected;
    flow = op.flow % FLOWS;
    if (op.write) begin
      table_writes++;
      if (op.sel == TBL_FLOW) begin
        model_bytes[op.bank][flow] = op.bytes;
        model_cells[op.bank][flow] = op.cells;
      end else if (op.sel == TBL_FLOW_PORT) begin
        model_port[flow] = op.port;
        model_generation[flow]++;
      end
      return;
    end
    table_reads++;
    expected = '0;
    if (op.sel == TBL_FLOW) begin
      expected[BUDGET_CELLS_W-1:0] = BUDGET_CELLS_W'(model_cells[op.bank][flow]);
      expected[BUDGET_CELLS_W+:BUDGET_BYTES_W] = BUDGET_BYTES_W'(model_bytes[op.bank][flow]);
    end else if (op.sel == TBL_FLOW_PORT) begin
      expected[PORT_W-1:0] = PORT_W'(model_port[flow]);
    end
    checks++;
    if (rdata !== expected) begin
      errors++;
      $error("table read of flow %0d table %0d bank %0d: got %h, model %h", flow, op.sel, op.bank,
             rdata, expected);
    end
  endfunction

  // Compare one decision with the model
  function automatic void check_decision(input frame_t frame, input decision_t got);
    drop_reason_e drop;
    int           index;
    int           tag;
    int           offset;
    port_state_t  state;
    port_state_t  next_state;
    model_decide(frame, drop, index, tag, offset);
    state = state_history[(frame.last_clock+2)%HIST][frame.port];
    checks++;

    // Count frames whose PE window changes on the clock after their decision point
    next_state = state_history[(frame.last_clock+3)%HIST][frame.port];
    if ((next_state.bank == state.bank)
        && ((next_state.dmin != state.dmin) || (next_state.lookahead != state.lookahead))) begin
      edge_frames++;
      if (drop == DROP_NONE) begin
        edge_placed++;
      end
    end
    if ((got.drop != drop) || (got.port != PORT_W'(frame.port)) || (got.flow != FLOW_W'(frame.flow))
        || (got.iface != IF_W'(frame.iface)) || (got.length != LEN_W'(frame.length))
        || (got.tag_loc != frame.tag_loc) || !got.detnet
        || ((drop == DROP_NONE) && ((got.index != CYCLE_W'(index)) || (got.tag != TAG_W'(tag))))) begin
      errors++;
      $error(
          "frame of flow %0d port %0d length %0d ending at %0d (b %0d): got drop %0d index %0d tag %0d, model drop %0d index %0d tag %0d",
          frame.flow, frame.port, frame.length, frame.last_clock, state.bcount, got.drop,
          got.index, got.tag, drop, index, tag);
    end
    if (drop == DROP_NONE) begin
      placed_count++;
      flow_placed[frame.flow%FLOWS]++;
      if (offset > flow_max_offset[frame.flow%FLOWS]) begin
        flow_max_offset[frame.flow%FLOWS] = offset;
      end
    end else begin
      flow_dropped[frame.flow%FLOWS]++;
    end
    drop_count[drop]++;

    // A protected flow stays within its contract, so it must get PE dmin every time
    for (int sender = 0; sender < num_senders; sender++) begin
      if (senders[sender].protect && (senders[sender].flow == frame.flow)
          && ((drop != DROP_NONE) || (offset != state.dmin))) begin
        errors++;
        $error("flow %0d within its contract was dropped or moved (drop %0d offset %0d)",
               frame.flow, drop, offset);
      end
    end
  endfunction

  // Pick the next frame from the sender that is due first
  function automatic bit next_offer(input int now);
    int best;
    int due;
    int length;
    best = -1;
    for (int sender = 0; sender < num_senders; sender++) begin
      if (senders[sender].active && ((best < 0) || (senders[sender].next_clock < senders[best].next_clock))) begin
        best = sender;
      end
    end
    // An urgent sender that is due goes first
    for (int sender = 0; sender < num_senders; sender++) begin
      if (senders[sender].active && senders[sender].urgent && (senders[sender].next_clock <= now)
          && (!senders[best].urgent || (senders[sender].next_clock < senders[best].next_clock))) begin
        best = sender;
      end
    end
    if (best < 0) begin
      return 1'b0;
    end
    length = $urandom_range(senders[best].length_max, senders[best].length_min);
    offer.port = senders[best].any_port ? $urandom_range(NUM_PORTS - 1, 0) : senders[best].port;
    offer.iface = senders[best].iface;
    offer.flow = senders[best].flow;
    offer.length = length;
    offer.tag_loc.kind = TAG_MPLS;
    offer.tag_loc.offset = TAG_OFFSET_W'($urandom_range(3, 0) * 4 + 14);
    offer.parse_drop = DROP_NONE;
    offer.cls = CLASS_PE;
    if ($urandom_range(99, 0) < other_percent) begin
      offer.cls = ($urandom_range(1, 0) == 0) ? CLASS_TRANSIT : CLASS_BE0;
    end
    if ($urandom_range(99, 0) < senders[best].parse_drop_percent) begin
      offer.parse_drop = ($urandom_range(1, 0) == 0) ? DROP_NO_TAG : DROP_BAD_KEEP;
    end
    due = senders[best].next_clock;
    if (due < last_accept + beats_of(length)) begin
      due = last_accept + beats_of(length);
    end
    if (due < now) begin
      due = now;
    end
    offer_from = due;
    senders[best].next_clock = due + senders[best].period;
    return 1'b1;
  endfunction

  // Drive the cycle broadcast and PE windows for the coming clock
  task automatic drive_ports(input int now);
    port_cfg_t   [NUM_PORTS-1:0][1:0] port_cfg;
    global_cfg_t                      global_cfg;
    port_cfg   = '0;
    global_cfg = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ((boundary_period[port] > 0) && (now >= next_boundary[port])) begin
        next_boundary[port] = now + boundary_period[port];
        port_bcount[port]++;
        if (swap_pending[port]) begin
          swap_pending[port] = 1'b0;
          port_bank[port] = !port_bank[port];
          port_n[port] = swap_new_n[port];
          port_cycle[port] = int'(port_bcount[port] % longint'(port_n[port]));
        end else begin
          port_cycle[port] = (port_cycle[port] + 1) % port_n[port];
        end
      end
      cycle_bus.running[port] <= port_running[port];
      cycle_bus.boundary[port] <= 1'b0;
      cycle_bus.cycle_id[port] <= CYCLE_W'(port_cycle[port]);
      cycle_bus.bcount[port] <= BCOUNT_W'(port_bcount[port]);
      cycle_bus.n[port] <= N_W'(port_n[port]);
      cycle_bus.bank[port] <= port_bank[port];
      for (int bank = 0; bank < 2; bank++) begin
        port_cfg[port][bank].pe_dmin = CYCLE_W'(cfg_dmin[port][bank]);
        port_cfg[port][bank].pe_lookahead = CYCLE_W'(cfg_lookahead[port][bank]);
      end
      state_history[now%HIST][port].running = port_running[port];
      state_history[now%HIST][port].cycle_id = port_cycle[port];
      state_history[now%HIST][port].bcount = port_bcount[port];
      state_history[now%HIST][port].n = port_n[port];
      state_history[now%HIST][port].bank = port_bank[port];
      state_history[now%HIST][port].dmin = cfg_dmin[port][port_bank[port]];
      state_history[now%HIST][port].lookahead = cfg_lookahead[port][port_bank[port]];
    end
    for (int iface = 0; iface < NUM_IFS; iface++) begin
      global_cfg.iface_pipe[iface]  = PIPE_W'(iface_pipe[iface]);
      pipe_history[now%HIST][iface] = iface_pipe[iface];
    end
    cfg_bus.port_cfg   <= port_cfg;
    cfg_bus.global_cfg <= global_cfg;
  endtask

  // Run every clock: outputs of the clock that ends here, then inputs of the next
  always @(posedge clk) begin
    int     now;
    frame_t frame;
    clock_count <= clock_count + 1;
    now = clock_count + 1;

    if (!rst_n) begin
      to_parse.delete();
      to_decide.delete();
      offer_valid  = 1'b0;
      table_active = 1'b0;
      table_bus.req <= 1'b0;
      table_bus.write <= 1'b0;
      table_bus.table_sel <= TBL_FLOW;
      table_bus.bank <= 1'b0;
      table_bus.addr <= '0;
      table_bus.wdata <= '0;
      parse_bus.valid <= 1'b0;
      parse_bus.result <= '0;
      model_reset();
    end else begin
      // Check the decision given on the clock that ends here
      if (to_decide.size() > 0 && (to_decide[0].last_clock + LAT_DECISION < now - 1)) begin
        errors++;
        $error("no decision for the frame ending at %0d", to_decide[0].last_clock);
        void'(to_decide.pop_front());
      end
      if (decision_bus.valid) begin
        if ((to_decide.size() == 0) || (to_decide[0].last_clock + LAT_DECISION != now - 1)) begin
          errors++;
          $error("decision at %0d without a frame", now - 1);
        end else begin
          frame = to_decide.pop_front();
          check_decision(frame, decision_bus.decision);
        end
      end

      // Apply a table access acknowledged on that clock, after the decision
      if (table_active) begin
        table_wait++;
        if (table_bus.ack) begin
          model_table(table_current, table_bus.rdata);
          table_active = 1'b0;
          table_bus.req <= 1'b0;
        end else if (table_wait > 3 * 1024 + FLOWS) begin
          $display("TEST FAILED table access not acknowledged");
          $fatal(1, "table access hung");
        end
      end
      if (!table_active && (table_ops.size() > 0)) begin
        table_current = table_ops.pop_front();
        table_active = 1'b1;
        table_wait = 0;
        table_bus.req <= 1'b1;
        table_bus.write <= table_current.write;
        table_bus.table_sel <= table_current.sel;
        table_bus.bank <= table_current.bank;
        table_bus.addr <= 16'(table_current.flow);
        table_bus.wdata <= '0;
        if (table_current.sel == TBL_FLOW_PORT) begin
          table_bus.wdata <= 64'(table_current.port);
        end else begin
          table_bus.wdata <= 64'({
            BUDGET_BYTES_W'(table_current.bytes), BUDGET_CELLS_W'(table_current.cells)
          });
        end
      end

      // A frame offered on the clock that ends here is taken unless held
      if (hold) begin
        hold_count++;
      end
      if (offer_valid && (offer_from <= now - 1) && !hold && init_done) begin
        frame = offer;
        frame.last_clock = now - 1;
        last_accept = now - 1;
        to_parse.push_back(frame);
        offer_valid = 1'b0;
      end
      if (!offer_valid) begin
        offer_valid = next_offer(now);
      end

      // Present parse results LAT_PARSE clocks after the last beat
      parse_bus.valid <= 1'b0;
      if ((to_parse.size() > 0) && (to_parse[0].last_clock + LAT_PARSE == now)) begin
        frame = to_parse.pop_front();
        parse_bus.valid <= 1'b1;
        parse_bus.result.port <= PORT_W'(frame.port);
        parse_bus.result.iface <= IF_W'(frame.iface);
        parse_bus.result.flow <= FLOW_W'(frame.flow);
        parse_bus.result.cls <= frame.cls;
        parse_bus.result.length <= LEN_W'(frame.length);
        parse_bus.result.in_cycle <= '0;
        parse_bus.result.tag_loc <= frame.tag_loc;
        parse_bus.result.drop <= frame.parse_drop;
        // Other classes pass by without a slot or a decision
        if (frame.cls == CLASS_PE) begin
          to_decide.push_back(frame);
        end
      end
    end

    drive_ports(now);

    // Report progress now and then
    if ((now % 20000) == 0) begin
      $display("clock %0d: %0d decisions checked, %0d placed, %0d holds", now, checks,
               placed_count, hold_count);
    end

    if (clock_count > 4_000_000) begin
      $display("TEST FAILED watchdog after %0d clocks", clock_count);
      $fatal(1, "watchdog");
    end
  end

  // Wait for a number of clocks
  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_tables();
    int start;
    start = clock_count;
    while ((table_ops.size() > 0) || table_active) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_decided();
    offer_valid = 1'b0;
    wait_clocks(2);
    while ((to_parse.size() > 0) || (to_decide.size() > 0)) begin
      @(posedge clk);
    end
    wait_clocks(4);
  endtask

  // Queue table accesses
  task automatic write_contract(input int flow, input bit bank, input longint bytes,
                                input longint cells);
    table_op_t op;
    op.write = 1'b1;
    op.sel   = TBL_FLOW;
    op.bank  = bank;
    op.flow  = flow;
    op.bytes = bytes;
    op.cells = cells;
    op.port  = 0;
    table_ops.push_back(op);
  endtask

  task automatic read_table(input int flow, input table_e sel, input bit bank);
    table_op_t op;
    op.write = 1'b0;
    op.sel   = sel;
    op.bank  = bank;
    op.flow  = flow;
    op.bytes = 0;
    op.cells = 0;
    op.port  = 0;
    table_ops.push_back(op);
  endtask

  task automatic bind_flow(input int flow, input int port);
    table_op_t op;
    op.write = 1'b1;
    op.sel   = TBL_FLOW_PORT;
    op.bank  = 1'b0;
    op.flow  = flow;
    op.bytes = 0;
    op.cells = 0;
    op.port  = port;
    table_ops.push_back(op);
  endtask

  task automatic program_flow(input int flow, input int port, input longint bytes,
                              input longint cells);
    bind_flow(flow, port);
    write_contract(flow, 1'b0, bytes, cells);
    write_contract(flow, 1'b1, bytes, cells);
  endtask

  function automatic int add_sender(input int flow, input int port, input int length_min,
                                    input int length_max, input int period);
    senders[num_senders].active = 1'b0;
    senders[num_senders].flow = flow;
    senders[num_senders].port = port;
    senders[num_senders].any_port = 1'b0;
    senders[num_senders].iface = (flow % 16) * 4 + 1;
    senders[num_senders].length_min = length_min;
    senders[num_senders].length_max = length_max;
    senders[num_senders].period = period;
    senders[num_senders].parse_drop_percent = 0;
    senders[num_senders].next_clock = 0;
    senders[num_senders].protect = 1'b0;
    senders[num_senders].urgent = 1'b0;
    num_senders++;
    return num_senders - 1;
  endfunction

  task automatic start_senders();
    for (int sender = 0; sender < num_senders; sender++) begin
      senders[sender].active = 1'b1;
      senders[sender].next_clock = clock_count + 1;
    end
  endtask

  task automatic stop_senders();
    for (int sender = 0; sender < num_senders; sender++) begin
      senders[sender].active = 1'b0;
    end
    wait_decided();
  endtask

  // Set one port's grid and PE window in both banks
  task automatic set_port(input int port, input int n, input int period, input int dmin,
                          input int lookahead);
    port_n[port] = n;
    port_cycle[port] = int'(port_bcount[port] % longint'(n));
    boundary_period[port] = period;
    next_boundary[port] = clock_count + period;
    port_running[port] = 1'b1;
    cfg_dmin[port][0] = dmin;
    cfg_dmin[port][1] = dmin;
    cfg_lookahead[port][0] = lookahead;
    cfg_lookahead[port][1] = lookahead;
  endtask

  task automatic apply_reset(input int clocks);
    rst_n <= 1'b0;
    wait_clocks(clocks);
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    int start;
    start = clock_count;
    while (!init_done) begin
      @(posedge clk);
      if (clock_count - start > 4 * FLOWS + 100) begin
        $display("TEST FAILED initialization did not finish");
        $fatal(1, "initialization hung");
      end
    end
    $display("initialization done after %0d clocks", clock_count - start);
  endtask

  // 64-byte frames of one flow on every clock
  task automatic test_same_flow_64();
    int sender;
    set_port(0, 8, 100, 1, 3);
    program_flow(5, 0, 3000, 60);
    wait_tables();
    sender = add_sender(5, 0, 60, 60, 1);
    start_senders();
    wait_clocks(3000);
    stop_senders();
    expect_seen(flow_placed[5] > 1000, "placed frames of the flow");
    expect_seen(drop_count[DROP_OVER_CONTRACT] > 100, "over-contract drops");
    expect_seen(flow_max_offset[5] == 3, "placement up to the look-ahead");
  endtask

  // One flow at three times its contract among flows within theirs
  task automatic test_three_times();
    int sender;
    set_port(1, 8, 400, 1, 4);
    for (int flow = 0; flow < 8; flow ++) begin
      program_flow(flow, 1, 3000, 200);
    end
    wait_tables();
    sender = add_sender(0, 1, 1000, 1000, 44);
    for (int flow = 1; flow < 8; flow ++) begin
      sender = add_sender(flow, 1, 500, 500, 100);
      senders[sender].protect = 1'b1;
    end
    start_senders();
    wait_clocks(12000);
    stop_senders();
    expect_seen(flow_dropped[0] > 50, "excess of the heavy flow dropped");
    expect_seen(flow_max_offset[0] == 4, "heavy flow placed up to the look-ahead");
    expect_seen(flow_placed[3] > 100, "frames of the flows within contract");
  endtask

  // 9,212-byte frames against contracts one byte and one cell short
  task automatic test_jumbo();
    int sender;
    set_port(2, 4, 2000, 0, 2);
    program_flow(9, 2, 9211, 100);
    wait_tables();
    sender = add_sender(9, 2, MAX_FRAME_BYTES, MAX_FRAME_BYTES, 150);
    start_senders();
    wait_clocks(1000);
    stop_senders();
    expect_seen(flow_placed[9] == 0, "no frame placed on a byte contract one short");
    write_contract(9, 1'b0, 9212, 100);
    write_contract(9, 1'b1, 9212, 100);
    wait_tables();
    start_senders();
    wait_clocks(1500);
    stop_senders();
    expect_seen(flow_placed[9] > 0, "a frame placed on an exact byte contract");
    write_contract(9, 1'b0, 100000, 36);
    write_contract(9, 1'b1, 100000, 36);
    wait_tables();
    begin
      int placed_before;
      placed_before = flow_placed[9];
      start_senders();
      wait_clocks(1500);
      stop_senders();
      expect_seen(flow_placed[9] == placed_before, "no frame placed on a cell contract one short");
    end
    write_contract(9, 1'b0, 100000, 37);
    write_contract(9, 1'b1, 100000, 37);
    wait_tables();
    start_senders();
    wait_clocks(1500);
    stop_senders();
    expect_seen(drop_count[DROP_OVER_CONTRACT] > 5, "over-contract drops of jumbo frames");
  endtask

  // Idle flows across several epoch periods, then frames to aliased counts
  task automatic test_epoch_alias(input bit saturated, input int period);
    int sender;
    int filler;
    int rounds;
    longint base;
    set_port(0, 8, period, 0, 2);
    set_port(3, 5, period + 1, 1, 4);
    for (int flow = 0; flow < 4; flow ++) begin
      program_flow(flow, 0, 60, 1);
    end
    for (int flow = 4; flow < 16; flow ++) begin
      program_flow(flow, 3, 2000, 40);
    end
    wait_tables();
    // Fill flows 0 and 1 to their contracts, then keep them idle
    for (int flow = 0; flow < 2; flow ++) begin
      sender = add_sender(flow, 0, 60, 60, 1);
      senders[sender].urgent = 1'b1;
    end
    if (saturated) begin
      for (int flow = 4; flow < 16; flow ++) begin
        filler = add_sender(flow, 3, 60, 60, 12);
      end
    end
    rounds = saturated ? 8 : 4;
    base   = port_bcount[0];
    start_senders();
    for (int round = 0; round < rounds; round++) begin
      // Flow 0 comes back every 2,048 counts, which a narrower epoch would alias. Flow 1
      // comes back every 4,096 counts, onto the epochs of its last charges, so only the
      // scrubber keeps it from reading them as live.
      while (port_bcount[0] < base + 2048 * round) begin
        @(posedge clk);
      end
      for (int flow = 0; flow < 2; flow ++) begin
        senders[flow].active = (flow == 0) || ((round % 2) == 0);
        senders[flow].next_clock = clock_count + 1;
      end
      wait_clocks(6 * period);
      for (int flow = 0; flow < 2; flow ++) begin
        senders[flow].active = 1'b0;
      end
      $display(
          "round %0d at boundary count %0d: %0d and %0d frames of flows 0 and 1 placed, %0d holds",
          round, port_bcount[0], flow_placed[0], flow_placed[1], hold_count);
    end
    stop_senders();
    expect_seen(flow_placed[0] > 8, "frames placed after aliasing counts");
    expect_seen(flow_placed[1] > 4, "frames placed after a whole epoch period idle");
    expect_seen(flow_dropped[0] > 8, "frames over their contract before aliasing counts");
    if (saturated) begin
      expect_seen(hold_count > 20, "held clocks under saturation");
    end
  endtask

  // Table writes and reads racing frames of the same flows
  task automatic test_table_race();
    int sender;
    set_port(0, 6, 150, 0, 3);
    set_port(1, 8, 170, 1, 5);
    for (int flow = 0; flow < 4; flow ++) begin
      program_flow(flow, 0, 1200, 30);
    end
    wait_tables();
    for (int flow = 0; flow < 4; flow ++) begin
      sender = add_sender(flow, 0, 60, 200, 1);
    end
    start_senders();
    for (int step = 0; step < 60; step++) begin
      int flow;
      flow = $urandom_range(3, 0);
      case ($urandom_range(
          5, 0
      ))
        0, 1:
        write_contract(flow, 1'($urandom_range(1, 0)), longint'($urandom_range(3000, 0)),
                       longint'($urandom_range(60, 0)));
        2: bind_flow(flow, $urandom_range(1, 0));
        3: read_table(flow, TBL_FLOW, 1'($urandom_range(1, 0)));
        4: read_table(flow, TBL_FLOW_PORT, 1'b0);
        default: begin
          swap_pending[0] = 1'b1;
          swap_new_n[0]   = 6;
        end
      endcase
      // Alternate a full pipe of 64-byte frames with longer frames that leave free slots
      for (int sender = 0; sender < 4; sender++) begin
        senders[sender].length_max = (step < 30) ? 60 : 200;
      end
      wait_tables();
      wait_clocks($urandom_range(200, 1));
    end
    stop_senders();
    expect_seen(table_writes > 30, "table writes during traffic");
    expect_seen(table_reads > 10, "table reads during traffic");
    expect_seen(drop_count[DROP_FLOW_PORT] > 0, "frames after a rebinding");
  endtask

  // Frames to ports other than their flow's
  task automatic test_wrong_port();
    int sender;
    set_port(0, 8, 300, 0, 3);
    set_port(1, 8, 300, 0, 3);
    set_port(2, 8, 300, 0, 3);
    for (int flow = 0; flow < 6; flow ++) begin
      program_flow(flow, flow % 2, 5000, 100);
    end
    wait_tables();
    for (int flow = 0; flow < 6; flow ++) begin
      sender = add_sender(flow, 0, 60, 1500, 4);
      senders[sender].any_port = 1'b1;
    end
    start_senders();
    wait_clocks(6000);
    stop_senders();
    expect_seen(drop_count[DROP_FLOW_PORT] > 100, "frames dropped for the flow port");
    expect_seen(placed_count > 100, "frames placed on their own port");
  endtask

  // Everything at random
  task automatic test_random();
    int sender;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int n;
      n = $urandom_range(MAX_N, MIN_N);
      set_port(port, n, $urandom_range(400, 60), $urandom_range(2, 0), $urandom_range(n - 1, 0));
      cfg_dmin[port][1] = $urandom_range(3, 0);
      cfg_lookahead[port][1] = $urandom_range(7, 0);
    end
    for (int iface = 0; iface < NUM_IFS; iface++) begin
      iface_pipe[iface] = ($urandom_range(9, 0) == 0) ? 2 : PIPE;
    end
    for (int flow = 0; flow < 24; flow ++) begin
      bind_flow(flow, $urandom_range(NUM_PORTS - 1, 0));
      write_contract(flow, 1'b0, longint'($urandom_range(20000, 500)), longint'($urandom_range(
                     200, 5)));
      write_contract(flow, 1'b1, longint'($urandom_range(20000, 500)), longint'($urandom_range(
                     200, 5)));
    end
    wait_tables();
    for (int flow = 0; flow < 24; flow ++) begin
      sender =
          add_sender(flow, 0, 60, ((flow % 8) == 7) ? MAX_FRAME_BYTES : 600, $urandom_range(40, 1));
      senders[sender].any_port = ($urandom_range(4, 0) == 0);
      senders[sender].port = model_port[flow%FLOWS];
      senders[sender].iface = $urandom_range(NUM_IFS - 1, 0);
      senders[sender].parse_drop_percent = 3;
    end
    // One sender always uses an interface of another pipe
    iface_pipe[NUM_IFS-1] = 2;
    senders[5].iface = NUM_IFS - 1;
    other_percent = 10;
    start_senders();
    for (int step = 0; step < 40; step++) begin
      int port;
      port = $urandom_range(NUM_PORTS - 1, 0);
      for (int other = 0; other < NUM_PORTS; other++) begin
        port_running[other] = 1'b1;
      end
      case ($urandom_range(
          4, 0
      ))
        0: begin
          swap_pending[port] = 1'b1;
          swap_new_n[port]   = $urandom_range(MAX_N, MIN_N);
        end
        1: port_running[port] = 1'b0;
        2:
        write_contract($urandom_range(23, 0), !port_bank[port], longint'($urandom_range(20000, 0)),
                       longint'($urandom_range(200, 0)));
        3: read_table($urandom_range(23, 0), TBL_FLOW, 1'($urandom_range(1, 0)));
        default: cfg_lookahead[port][!port_bank[port]] = $urandom_range(7, 0);
      endcase
      wait_clocks($urandom_range(1500, 200));
      wait_tables();
    end
    stop_senders();
    expect_seen(placed_count > 500, "placed frames");
    expect_seen(drop_count[DROP_OVER_CONTRACT] > 0, "over-contract drops");
    expect_seen(drop_count[DROP_IF_WRONG_PIPE] > 0, "wrong-pipe drops");
    expect_seen(drop_count[DROP_PORT_DISABLED] > 0, "stopped-port drops");
  endtask

  // Reset in mid-traffic, and a table access on the first clock after reset
  task automatic test_reset();
    int sender;
    set_port(0, 8, 120, 0, 4);
    program_flow(2, 0, 2400, 50);
    program_flow(3, 0, 1800, 50);
    wait_tables();
    sender = add_sender(2, 0, 60, 600, 1);
    sender = add_sender(3, 0, 60, 600, 2);
    start_senders();
    wait_clocks(1777);
    rst_n <= 1'b0;
    wait_clocks(3);
    // The access is queued during reset and presented on the first clock after it
    bind_flow(2, 0);
    rst_n <= 1'b1;
    wait_init();
    write_contract(2, 1'b0, 2400, 50);
    write_contract(2, 1'b1, 2400, 50);
    read_table(3, TBL_FLOW, 1'b0);
    wait_tables();
    wait_clocks(2000);
    stop_senders();
    expect_seen(drop_count[DROP_OVER_CONTRACT] > 0, "unprogrammed flow dropped after reset");
    expect_seen(flow_placed[2] > 200, "frames placed after reset");
  endtask

  // Writes of the active bank's PE window at every distance from the frames' decision points
  task automatic test_window_write();
    int sender;
    set_port(0, 8, 160, 1, 5);
    for (int flow = 0; flow < 4; flow ++) begin
      program_flow(flow, 0, 1500, 40);
    end
    wait_tables();
    for (int flow = 0; flow < 4; flow ++) begin
      sender = add_sender(flow, 0, 60, 180, 1);
    end
    start_senders();
    for (int step = 0; step < 1200; step++) begin
      int dmin;
      dmin = $urandom_range(3, 0);
      // Change the active bank, as a WINDOW write does on the clock its response rises
      cfg_dmin[0][port_bank[0]] = dmin;
      cfg_lookahead[0][port_bank[0]] = $urandom_range(7, dmin);
      wait_clocks($urandom_range(5, 1));
      if ((step % 200) == 199) begin
        $display("step %0d: %0d frames with a window change after their decision point, %0d placed",
                 step + 1, edge_frames, edge_placed);
      end
    end
    stop_senders();
    expect_seen(edge_frames > 300, "frames with a window change after their decision point");
    expect_seen(edge_placed > 100, "placed frames with a window change after their decision point");
    expect_seen(drop_count[DROP_OVER_CONTRACT] > 100, "over-contract drops");
  endtask

  // Fail a test whose stimulus did not reach its case
  function automatic void expect_seen(input bit seen, input string what);
    checks++;
    if (!seen) begin
      errors++;
      $error("scenario not reached: %s", what);
    end
  endfunction

  initial begin
    rst_n <= 1'b0;
    clock_count = 0;
    checks = 0;
    errors = 0;
    num_senders = 0;
    offer_valid = 1'b0;
    last_accept = -100;
    table_active = 1'b0;
    placed_count = 0;
    table_reads = 0;
    table_writes = 0;
    hold_count = 0;
    other_percent = 0;
    edge_frames = 0;
    edge_placed = 0;
    for (int flow = 0; flow < FLOWS; flow ++) begin
      model_generation[flow] = 0;
      flow_placed[flow] = 0;
      flow_dropped[flow] = 0;
      flow_max_offset[flow] = -1;
    end
    for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
      drop_count[reason] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      boundary_period[port] = 0;
      next_boundary[port] = 0;
      port_running[port] = 1'b0;
      port_n[port] = 8;
      port_bank[port] = 1'b0;
      port_cycle[port] = 0;
      port_bcount[port] = 64'(port) * 1000 + 5;
      swap_pending[port] = 1'b0;
      swap_new_n[port] = 8;
      for (int bank = 0; bank < 2; bank++) begin
        cfg_dmin[port][bank] = 0;
        cfg_lookahead[port][bank] = 0;
      end
    end
    for (int iface = 0; iface < NUM_IFS; iface++) begin
      iface_pipe[iface] = PIPE;
    end


    cfg_bus.swap_arm <= '0;
    cfg_bus.swap_bcount <= '0;
    cfg_bus.init_done <= 1'b0;
    cfg_bus.iface_enable <= '0;
    cfg_bus.iface_tag_mode <= '0;
    cfg_bus.inject_valid <= 1'b0;
    cfg_bus.inject_mem <= MEM_DATA;
    cfg_bus.inject_double <= 1'b0;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "pe_random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("test %s, seed %0d, %0d flows", test_name, seed, FLOWS);

    wait_clocks(5);
    apply_reset(4);
    wait_init();

    case (test_name)
      "pe_same_flow_64": test_same_flow_64();
      "pe_three_times": test_three_times();
      "pe_jumbo": test_jumbo();
      "pe_epoch_alias": test_epoch_alias(1'b0, 4);
      "pe_epoch_saturated": test_epoch_alias(1'b1, 6);
      "pe_table_race": test_table_race();
      "pe_wrong_port": test_wrong_port();
      "pe_random": test_random();
      "pe_reset": test_reset();
      "pe_window_write": test_window_write();
      default: begin
        $display("TEST FAILED unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase

    wait_clocks(20);
    for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
      if (drop_count[reason] > 0) begin
        $display("  drop reason %0d: %0d frames", reason, drop_count[reason]);
      end
    end
    $display(
        "decisions: %0d placed, %0d over contract, %0d flow port, %0d table reads, %0d table writes, %0d holds",
        placed_count, drop_count[DROP_OVER_CONTRACT], drop_count[DROP_FLOW_PORT], table_reads,
        table_writes, hold_count);
    if ((errors == 0) && (checks > 0)) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
