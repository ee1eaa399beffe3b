// Cycle mapper and interface budgets of one pipe

module gt_mapper
  import gt_pkg::*;
#(
    parameter int PIPE = 0
) (
    input logic                   clk,
    input logic                   rst_n,
          gt_parse_if.mapper      parse,
          gt_cfg_if.unit          cfg,
          gt_cycle_if.user        cycle,
          gt_table_if.table_owner iface_table,
          gt_decision_if.mon      pe_outcome,
          gt_decision_if.mapper   outcome
);

  // Interface table entry held here, one RAM per bank
  localparam int ENTRY_ADDR_W = IF_W + PORT_W;
  localparam int NUM_ENTRIES = NUM_IFS * NUM_PORTS;

  typedef struct packed {
    logic [CYCLE_W-1:0]        offset;
    logic [BUDGET_BYTES_W-1:0] budget_bytes;
    logic [BUDGET_CELLS_W-1:0] budget_cells;
  } budget_entry_t;
  localparam int BUDGET_ENTRY_W = $bits(budget_entry_t);

  // Budget counters: one word per entry, one slot per boundary count mod 8.
  // A slot keeps the rest of the boundary count as its epoch, so a slot of an
  // older cycle reads as empty.
  localparam int SLOTS = MAX_N;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int EPOCH_W = BCOUNT_W - SLOT_W;

  typedef struct packed {
    logic [EPOCH_W-1:0]        epoch;
    logic [BUDGET_BYTES_W-1:0] bytes;
    logic [BUDGET_CELLS_W-1:0] cells;
  } slot_t;
  typedef slot_t [SLOTS-1:0] counter_word_t;
  localparam int COUNTER_WORD_W = $bits(counter_word_t);

  localparam int BEATS_W = LEN_W - 6 + 1;
  localparam int REMAIN_BYTES_W = BUDGET_BYTES_W + 1;
  localparam int REMAIN_CELLS_W = BUDGET_CELLS_W + 1;

  // Frame as it moves down the pipeline
  typedef struct packed {
    logic [PORT_W-1:0]        port;
    logic [IF_W-1:0]          iface;
    logic [FLOW_W-1:0] flow;
    logic [CLASS_W-1:0]       cls;
    logic [LEN_W-1:0]         length;
    tag_loc_t                 tag_loc;
    drop_reason_e             parse_drop;
    logic                     transit;
    logic                     wrong_pipe;
    logic                     enabled;
    logic                     running;
    logic                     tag_ok;
    logic [FRAME_CELLS_W-1:0] cells;
  } frame_t;

  // Transmit cycle of the frame's port at the decision point
  typedef struct packed {
    logic [CYCLE_W-1:0]  in_cycle;
    logic                bank;
    logic [CYCLE_W-1:0]  current;
    logic [N_W-1:0]      n;
    logic [CYCLE_W-1:0]  dmin;
    logic [CYCLE_W-1:0]  dmax;
    logic [BCOUNT_W-1:0] bcount;
  } cycle_t;

  // Transmit cycle and window of every port, one clock late to line up with the parser
  logic          [     NUM_PORTS-1:0]                                  seen_running;
  logic          [     NUM_PORTS-1:0][       CYCLE_W-1:0]              seen_cycle;
  logic          [     NUM_PORTS-1:0][      BCOUNT_W-1:0]              seen_bcount;
  logic          [     NUM_PORTS-1:0][           N_W-1:0]              seen_n;
  logic          [     NUM_PORTS-1:0]                                  seen_bank;
  logic          [     NUM_PORTS-1:0][               1:0][CYCLE_W-1:0] seen_dmin;
  logic          [     NUM_PORTS-1:0][               1:0][CYCLE_W-1:0] seen_dmax;

  // Stage 0
  frame_t                                                              m0;
  cycle_t                                                              m0_cycle;
  logic          [  ENTRY_ADDR_W-1:0]                                  m0_entry;
  logic          [       BEATS_W-1:0]                                  m0_beats;

  // Stage 1
  logic                                                                m1_valid;
  frame_t                                                              m1;
  cycle_t                                                              m1_cycle;
  logic          [               1:0][BUDGET_ENTRY_W-1:0]              entry_data;
  budget_entry_t                                                       m1_entry;
  logic          [       CYCLE_W-1:0]                                  m1_out_cycle;

  // Stage 2
  logic                                                                m2_valid;
  frame_t                                                              m2;
  logic          [       CYCLE_W-1:0]                                  m2_current;
  logic          [           N_W-1:0]                                  m2_n;
  logic          [       CYCLE_W-1:0]                                  m2_dmin;
  logic          [       CYCLE_W-1:0]                                  m2_dmax;
  logic          [      BCOUNT_W-1:0]                                  m2_bcount;
  logic          [BUDGET_BYTES_W-1:0]                                  m2_budget_bytes;
  logic          [BUDGET_CELLS_W-1:0]                                  m2_budget_cells;
  logic          [       CYCLE_W-1:0]                                  m2_out_cycle;
  logic          [       CYCLE_W-1:0]                                  m2_distance;
  logic                                                                m2_late;
  logic                                                                m2_early;

  // Stage 3
  logic                                                                m3_valid;
  frame_t                                                              m3;
  logic                                                                m3_granted;
  logic          [       CYCLE_W-1:0]                                  m3_out_cycle;
  logic                                                                m3_late;
  logic                                                                m3_early;
  logic          [      BCOUNT_W-1:0]                                  m3_target;
  logic          [REMAIN_BYTES_W-1:0]                                  m3_remain_bytes;
  logic          [REMAIN_CELLS_W-1:0]                                  m3_remain_cells;

  // Stage 4
  logic                                                                m4_valid;
  frame_t                                                              m4;
  logic                                                                m4_granted;
  logic          [       CYCLE_W-1:0]                                  m4_out_cycle;
  logic                                                                m4_late;
  logic                                                                m4_early;
  logic          [      BCOUNT_W-1:0]                                  m4_target;
  logic          [REMAIN_BYTES_W-1:0]                                  m4_remain_bytes;
  logic          [REMAIN_CELLS_W-1:0]                                  m4_remain_cells;
  logic                                                                m4_chargeable;

  // Counter access
  logic                                                                counter_req_ready;
  logic                                                                counter_rsp_valid;
  logic          [  ENTRY_ADDR_W-1:0]                                  counter_rsp_addr;
  counter_word_t                                                       counter_rsp_data;
  logic                                                                counter_wr_valid;
  counter_word_t                                                       counter_wr_data;
  logic          [   NUM_ENTRIES-1:0]                                  word_written;
  logic                                                                word_live;
  slot_t                                                               slot_read;
  logic                                                                slot_live;
  logic          [BUDGET_BYTES_W-1:0]                                  used_bytes;
  logic          [BUDGET_CELLS_W-1:0]                                  used_cells;
  logic                                                                fits;
  logic                                                                live_fits;
  logic          [BUDGET_BYTES_W-1:0]                                  live_bytes;
  logic          [BUDGET_CELLS_W-1:0]                                  live_cells;
  logic          [         SLOTS-1:0]                                  m4_slot_select;
  slot_t                                                               slot_next;
  drop_reason_e                                                        m4_drop;

  // Table writes
  logic                                                                table_write;
  budget_entry_t                                                       table_entry;
  logic          [               1:0]                                  entry_write;

  // Return x mod n for x below 8n, by subtracting 4n, 2n and n
  function automatic logic [CYCLE_W-1:0] mod_n(input logic [CYCLE_W:0] x, input logic [N_W-1:0] n);
    logic [CYCLE_W+2:0] value;
    value = (CYCLE_W + 3)'(x);
    for (int shift = 2; shift >= 0; shift--) begin
      if (value >= ((CYCLE_W + 3)'(n) << shift)) begin
        value = value - ((CYCLE_W + 3)'(n) << shift);
      end
    end
    return value[CYCLE_W-1:0];
  endfunction

  // Sample every port's transmit cycle and window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_running <= '0;
    end else begin
      seen_running <= cycle.running;
    end
  end

  always_ff @(posedge clk) begin
    seen_cycle  <= cycle.cycle_id;
    seen_bcount <= cycle.bcount;
    seen_n      <= cycle.n;
    seen_bank   <= cycle.bank;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int bank = 0; bank < 2; bank++) begin
        seen_dmin[port][bank] <= cfg.port_cfg[port][bank].dmin;
        seen_dmax[port][bank] <= cfg.port_cfg[port][bank].dmax;
      end
    end
  end

  // Stage 0: pick the port's cycle and the entry's enable and binding
  assign m0_entry = {parse.result.iface, parse.result.port};
  assign m0_beats = BEATS_W'(((LEN_W + 1)'(parse.result.length) + (LEN_W + 1)'(BEAT_BYTES - 1)) >> 6);

  always_comb begin
    m0_cycle.in_cycle = parse.result.in_cycle;
    m0_cycle.bank = seen_bank[parse.result.port];
    m0_cycle.current = seen_cycle[parse.result.port];
    m0_cycle.n = seen_n[parse.result.port];
    m0_cycle.bcount = seen_bcount[parse.result.port];
    m0_cycle.dmin = seen_dmin[parse.result.port][m0_cycle.bank];
    m0_cycle.dmax = seen_dmax[parse.result.port][m0_cycle.bank];

    m0.port = parse.result.port;
    m0.iface = parse.result.iface;
    m0.flow = parse.result.flow;
    m0.cls = parse.result.cls;
    m0.length = parse.result.length;
    m0.tag_loc = parse.result.tag_loc;
    m0.parse_drop = parse.result.drop;
    m0.transit = parse.result.cls == CLASS_TRANSIT;
    m0.running = seen_running[parse.result.port];
    m0.wrong_pipe = cfg.global_cfg.iface_pipe[parse.result.iface] != PIPE_W'(PIPE);
    m0.enabled = cfg.iface_enable[parse.result.iface][parse.result.port][m0_cycle.bank];
    m0.tag_ok = N_W'(parse.result.in_cycle) < m0_cycle.n;
    // Charge the cells the length alone gives: one for a short frame, else ceil((B + 3) / 4)
    m0.cells      = (m0_beats <= BEATS_W'(3)) ? FRAME_CELLS_W'(1)
                  : FRAME_CELLS_W'((m0_beats + BEATS_W'(2 * BEATS_PER_CELL - 2)) >> 2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
      m2_valid <= 1'b0;
      m3_valid <= 1'b0;
      m4_valid <= 1'b0;
    end else begin
      m1_valid <= parse.valid;
      m2_valid <= m1_valid;
      m3_valid <= m2_valid;
      m4_valid <= m3_valid;
    end
  end

  // Read both banks of the entry
  assign table_write = iface_table.req && !iface_table.ack && iface_table.write
                     && (iface_table.table_sel == TBL_IFACE);
  // The budget fields are the low bits of an interface entry
  assign table_entry = budget_entry_t'(iface_table.wdata[BUDGET_ENTRY_W-1:0]);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign entry_write[b] = table_write && (iface_table.bank == 1'(b));

    gt_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH(BUDGET_ENTRY_W)
    ) u_entries (
        .clk(clk),
        .wr_en(entry_write[b]),
        .wr_addr(iface_table.addr[ENTRY_ADDR_W-1:0]),
        .wr_data(table_entry),
        .rd_en(parse.valid),
        .rd_addr(m0_entry),
        .rd_data(entry_data[b])
    );
  end

  // Acknowledge a table access on the next clock; reads are served by the register block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iface_table.ack <= 1'b0;
    end else begin
      iface_table.ack <= iface_table.req && !iface_table.ack;
    end
  end

  assign iface_table.rdata = '0;

  // Stage 1: map the incoming cycle
  always_ff @(posedge clk) begin
    m1       <= m0;
    m1_cycle <= m0_cycle;
  end

  assign m1_entry = budget_entry_t'(entry_data[m1_cycle.bank]);
  assign m1_out_cycle = mod_n(
      (CYCLE_W + 1)'(m1_cycle.in_cycle) + (CYCLE_W + 1)'(m1_entry.offset), m1_cycle.n
  );

  // Stage 2: distance to the transmit cycle and window
  always_ff @(posedge clk) begin
    m2              <= m1;
    m2_current      <= m1_cycle.current;
    m2_n            <= m1_cycle.n;
    m2_dmin         <= m1_cycle.dmin;
    m2_dmax         <= m1_cycle.dmax;
    m2_bcount       <= m1_cycle.bcount;
    m2_budget_bytes <= m1_entry.budget_bytes;
    m2_budget_cells <= m1_entry.budget_cells;
    m2_out_cycle    <= m1_out_cycle;
  end

  always_comb begin
    if (m2_out_cycle >= m2_current) begin
      m2_distance = m2_out_cycle - m2_current;
    end else begin
      m2_distance = CYCLE_W'(N_W'(m2_out_cycle) + m2_n - N_W'(m2_current));
    end
  end

  assign m2_late  = m2_distance < m2_dmin;
  assign m2_early = m2_distance > m2_dmax;

  // Stage 3: target boundary count and room left in the budgets
  always_ff @(posedge clk) begin
    m3              <= m2;
    m3_granted      <= counter_req_ready;
    m3_out_cycle    <= m2_out_cycle;
    m3_late         <= m2_late;
    m3_early        <= m2_early;
    m3_target       <= m2_bcount + BCOUNT_W'(m2_distance);
    m3_remain_bytes <= REMAIN_BYTES_W'(m2_budget_bytes) - REMAIN_BYTES_W'(m2.length);
    m3_remain_cells <= REMAIN_CELLS_W'(m2_budget_cells) - REMAIN_CELLS_W'(m2.cells);
  end

  // Stage 4: charge the budget slot of the target cycle
  always_ff @(posedge clk) begin
    m4              <= m3;
    m4_granted      <= m3_granted;
    m4_out_cycle    <= m3_out_cycle;
    m4_late         <= m3_late;
    m4_early        <= m3_early;
    m4_target       <= m3_target;
    m4_slot_select  <= SLOTS'(1) << m3_target[SLOT_W-1:0];
    m4_remain_bytes <= m3_remain_bytes;
    m4_remain_cells <= m3_remain_cells;
  end

  assign m4_chargeable = m4_valid && m4.transit && (m4.parse_drop == DROP_NONE) && !m4.wrong_pipe
                       && m4.enabled && m4.running && m4.tag_ok && !m4_late && !m4_early;

  // Request at stage 2 so the word arrives at stage 4. Software never reads
  // the counters, so the table port of the pipeline stays idle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          counter_cfg_ack;
  counter_word_t counter_cfg_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  gt_rmw_pipe #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(COUNTER_WORD_W),
      .STEAL_AFTER(1023)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(m2_valid && m2.transit),
      .req_ready(counter_req_ready),
      .req_addr({m2.iface, m2.port}),
      .rsp_valid(counter_rsp_valid),
      .rsp_addr(counter_rsp_addr),
      .rsp_data(counter_rsp_data),
      .wr_valid(counter_wr_valid),
      .wr_data(counter_wr_data),
      .cfg_req(1'b0),
      .cfg_we(1'b0),
      .cfg_addr('0),
      .cfg_wdata('0),
      .cfg_ack(counter_cfg_ack),
      .cfg_rdata(counter_cfg_rdata)
  );

  // Track which words have been written since reset, so no RAM word is trusted before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_written <= '0;
    end else if (counter_wr_valid) begin
      word_written[counter_rsp_addr] <= 1'b1;
    end
  end

  assign word_live = word_written[counter_rsp_addr];

  // Pick the target slot with a one-hot select decoded a stage early
  always_comb begin
    slot_read = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_read = slot_read | (counter_rsp_data[slot] & {$bits(slot_t) {m4_slot_select[slot]}});
    end
  end

  assign slot_live = word_live && (slot_read.epoch == m4_target[BCOUNT_W-1:SLOT_W]);
  assign used_bytes = slot_read.bytes;
  assign used_cells = slot_read.cells;

  // Compare and add as if the slot were live while its epoch is checked, then choose.
  // A request the pipeline did not take gets no read data and so never fits.
  assign live_fits = (REMAIN_BYTES_W'(used_bytes) <= m4_remain_bytes)
                   && (REMAIN_CELLS_W'(used_cells) <= m4_remain_cells);
  assign live_bytes = used_bytes + BUDGET_BYTES_W'(m4.length);
  assign live_cells = used_cells + BUDGET_CELLS_W'(m4.cells);

  assign fits = m4_granted && !m4_remain_bytes[REMAIN_BYTES_W-1] && !m4_remain_cells[REMAIN_CELLS_W-1]
              && (!slot_live || live_fits);

  assign slot_next = '{
          epoch: m4_target[BCOUNT_W-1:SLOT_W],
          bytes: slot_live ? live_bytes : BUDGET_BYTES_W'(m4.length),
          cells: slot_live ? live_cells : BUDGET_CELLS_W'(m4.cells)
      };

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_write
    assign counter_wr_data[slot] = m4_slot_select[slot] ? slot_next
                                 : (word_live ? counter_rsp_data[slot] : '0);
  end

  assign counter_wr_valid = counter_rsp_valid && m4_chargeable && fits;

  // Pick the drop reason of highest priority
  always_comb begin
    if (m4.parse_drop != DROP_NONE) begin
      m4_drop = m4.parse_drop;
    end else if (m4.wrong_pipe) begin
      m4_drop = DROP_IF_WRONG_PIPE;
    end else if (m4.cls == CLASS_PE) begin
      m4_drop = DROP_PE_NOT_BUILT;
    end else if (!m4.transit) begin
      m4_drop = DROP_NONE;
    end else if (!m4.enabled) begin
      m4_drop = DROP_IF_DISABLED;
    end else if (!m4.running) begin
      m4_drop = DROP_PORT_DISABLED;
    end else if (!m4.tag_ok) begin
      m4_drop = DROP_NO_TAG;
    end else if (m4_late) begin
      m4_drop = DROP_LATE;
    end else if (m4_early) begin
      m4_drop = DROP_EARLY;
    end else if (!fits) begin
      m4_drop = DROP_OVER_BUDGET;
    end else begin
      m4_drop = DROP_NONE;
    end
  end

  // Register the decision
  logic      map_valid;
  decision_t map_decision;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_valid <= 1'b0;
    end else begin
      map_valid <= m4_valid;
    end
  end

  always_ff @(posedge clk) begin
    map_decision.port    <= m4.port;
    map_decision.iface   <= m4.iface;
    map_decision.flow    <= m4.flow;
    map_decision.detnet  <= m4.transit || (m4.cls == CLASS_PE);
    map_decision.index   <= m4.transit ? m4_out_cycle : m4.cls[BE_CLASS_W-1:0];
    map_decision.tag     <= m4.transit ? m4_target[TAG_W-1:0] : '0;
    map_decision.length  <= m4.length;
    map_decision.tag_loc <= m4.tag_loc;
    map_decision.drop    <= m4_drop;
  end

  // Take the regulator's decision for PE frames, given on the same clock
  assign outcome.valid    = map_valid;
  assign outcome.decision = pe_outcome.valid ? pe_outcome.decision : map_decision;

endmodule
