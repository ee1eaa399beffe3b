// Mapper budget proof harness

module gt_mapper_formal
  import gt_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              parse_valid,
    input parse_result_t                                     parse_result,
    input logic          [NUM_PORTS-1:0]                     cycle_running,
    input logic          [NUM_PORTS-1:0]                     cycle_boundary,
    input logic          [NUM_PORTS-1:0][  CYCLE_W-1:0]      cycle_id,
    input logic          [NUM_PORTS-1:0]                     bcount_step,
    input logic          [NUM_PORTS-1:0][      N_W-1:0]      cycle_n,
    input logic          [NUM_PORTS-1:0]                     cycle_bank,
    input port_cfg_t     [NUM_PORTS-1:0][          1:0]      port_cfg,
    input global_cfg_t                                       global_cfg,
    input logic          [  NUM_IFS-1:0][NUM_PORTS-1:0][1:0] iface_enable,
    input logic                                              table_req,
    input logic                                              table_write,
    input table_e                                            table_sel,
    input logic                                              table_bank,
    input logic          [         15:0]                     table_addr,
    input logic          [         63:0]                     table_wdata
);

  localparam int ENTRY_W = IF_W + PORT_W;

  gt_parse_if parse (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_cycle_if cycle (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_table_if iface_table (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_decision_if pe_outcome (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gt_decision_if outcome (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Start every port's boundary count at any value and advance it by at most one a clock, as
  // the cycle timer does, so within the bound no count comes round again and each target count
  // names one boundary
  logic [NUM_PORTS-1:0][BCOUNT_W-1:0] bcount;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bcount[p] <= bcount[p] + BCOUNT_W'(bcount_step[p]);
    end
  end

  // Drive the unit's inputs from the harness
  assign parse.valid = parse_valid;
  assign parse.result = parse_result;
  assign cycle.running = cycle_running;
  assign cycle.boundary = cycle_boundary;
  assign cycle.cycle_id = cycle_id;
  assign cycle.bcount = bcount;
  assign cycle.n = cycle_n;
  assign cycle.bank = cycle_bank;
  assign cfg.port_cfg = port_cfg;
  assign cfg.global_cfg = global_cfg;
  assign cfg.swap_arm = '0;
  assign cfg.swap_bcount = '0;
  assign cfg.init_done = 1'b1;
  assign cfg.iface_enable = iface_enable;
  assign cfg.iface_tag_mode = '0;
  assign cfg.inject_valid = 1'b0;
  assign cfg.inject_mem = MEM_DATA;
  assign cfg.inject_double = 1'b0;
  assign iface_table.req = table_req;
  assign iface_table.write = table_write;
  assign iface_table.table_sel = table_sel;
  assign iface_table.bank = table_bank;
  assign iface_table.addr = table_addr;
  assign iface_table.wdata = table_wdata;
  assign pe_outcome.valid = 1'b0;
  assign pe_outcome.decision = '0;

  gt_mapper #(
      .PIPE(0)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .parse      (parse),
      .cfg        (cfg),
      .cycle      (cycle),
      .iface_table(iface_table),
      .pe_outcome (pe_outcome),
      .outcome    (outcome)
  );

`ifdef FORMAL
  localparam int MAP_CLOCKS = LAT_DECISION - LAT_PARSE;
  localparam int LEDGER_BYTES_W = BUDGET_BYTES_W + 2;
  localparam int LEDGER_CELLS_W = BUDGET_CELLS_W + 2;

  typedef struct packed {
    logic             valid;
    logic             watched;
    logic             bank;
    logic [LEN_W-1:0] length;
    logic [LEN_W:0]   cells;
  } frame_t;

  logic         [               1:0]               started = '0;
  logic         [       ENTRY_W-1:0]               watch_entry;
  logic         [      BCOUNT_W-1:0]               watch_target;
  logic                                            entry_write;
  iface_entry_t [               1:0]               entry;

  // Port state one clock before a frame
  logic         [     NUM_PORTS-1:0][BCOUNT_W-1:0] seen_bcount;
  logic         [     NUM_PORTS-1:0][ CYCLE_W-1:0] seen_id;
  logic         [     NUM_PORTS-1:0][     N_W-1:0] seen_n;
  logic         [     NUM_PORTS-1:0]               seen_bank;

  logic         [           LEN_W:0]               frame_beats;
  frame_t                                          frame_in;
  logic         [       CYCLE_W-1:0]               frame_offset;
  logic         [           N_W-1:0]               frame_out;
  logic         [           N_W-1:0]               frame_distance;
  frame_t       [    MAP_CLOCKS-1:0]               frames;
  frame_t                                          decided;
  logic         [LEDGER_BYTES_W-1:0]               charged_bytes;
  logic         [LEDGER_CELLS_W-1:0]               charged_cells;
  logic                                            fits_bytes;
  logic                                            fits_cells;
  logic                                            forwarded;
  logic                                            refused;

  // Watch one entry and one target count chosen at start
  always_ff @(posedge clk) begin
    watch_entry  <= watch_entry;
    watch_target <= watch_target;
    if (started != 2'd3) begin
      started <= started + 1'b1;
    end
  end

  // Hold reset for two clocks and write the watched entry's two banks on clocks 1 and 2, once
  // the table acknowledge is out of reset, and never again
  assign entry_write = table_req && table_write && (table_sel == TBL_IFACE) &&
                       (table_addr[ENTRY_W-1:0] == watch_entry);

  always_comb begin
    if (started < 2'd2) begin
      assume (!rst_n);
    end
    if (started == 2'd1 || started == 2'd2) begin
      assume (entry_write && (table_bank == started[1]));
    end else begin
      assume (!entry_write);
    end
  end

  always_ff @(posedge clk) begin
    if (started == 2'd1 || started == 2'd2) begin
      entry[started[1]] <= iface_entry_t'(table_wdata[$bits(iface_entry_t)-1:0]);
    end
  end

  // Keep lengths within the parser's limit and every port's cycle within the timer's range
  always_comb begin
    if (parse_valid && (parse_result.drop == DROP_NONE)) begin
      assume (parse_result.length <= LEN_W'(MAX_FRAME_BYTES));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume ((cycle_n[p] >= N_W'(MIN_N)) && (cycle_n[p] <= N_W'(MAX_N)));
      assume (N_W'(cycle_id[p]) < cycle_n[p]);
    end
  end

  always_ff @(posedge clk) begin
    seen_bcount <= bcount;
    seen_id     <= cycle_id;
    seen_n      <= cycle_n;
    seen_bank   <= cycle_bank;
  end

  // Map the frame by the cycle mapping rules of the ingress specification. The remainders are
  // taken by subtraction, which the solver handles faster than a modulo; a tagged frame has
  // incoming cycle plus offset below 4N, so three steps suffice.
  assign frame_offset = entry[seen_bank[parse_result.port]].offset;

  always_comb begin
    frame_out = N_W'(parse_result.in_cycle) + N_W'(frame_offset);
    for (int step = 0; step < 3; step++) begin
      if (frame_out >= seen_n[parse_result.port]) begin
        frame_out = frame_out - seen_n[parse_result.port];
      end
    end
    frame_distance = frame_out + seen_n[parse_result.port] - N_W'(seen_id[parse_result.port]);
    if (frame_distance >= seen_n[parse_result.port]) begin
      frame_distance = frame_distance - seen_n[parse_result.port];
    end
  end

  assign frame_beats = ((LEN_W + 1)'(parse_result.length) + (LEN_W + 1)'(BEAT_BYTES - 1)) >> $clog2(
      BEAT_BYTES
  );

  always_comb begin
    frame_in.valid = parse_valid;
    frame_in.watched = (parse_result.cls == CLASS_TRANSIT) && (parse_result.drop == DROP_NONE) &&
                       ({parse_result.iface, parse_result.port} == watch_entry) &&
                       (N_W'(parse_result.in_cycle) < seen_n[parse_result.port]) &&
                       (seen_bcount[parse_result.port] + BCOUNT_W'(frame_distance) == watch_target);
    frame_in.bank = seen_bank[parse_result.port];
    frame_in.length = parse_result.length;
    frame_in.cells = (frame_beats <= (LEN_W + 1)'(3)) ? (LEN_W + 1)'(1)
                   : (frame_beats + (LEN_W + 1)'(3) + (LEN_W + 1)'(BEATS_PER_CELL - 1)) >>
                     $clog2(BEATS_PER_CELL);
  end

  // Carry each frame to its decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames <= '0;
    end else begin
      frames <= {frames[MAP_CLOCKS-2:0], frame_in};
    end
  end

  assign decided   = frames[MAP_CLOCKS-1];
  assign forwarded = decided.watched && (outcome.decision.drop == DROP_NONE);
  assign refused   = decided.watched && (outcome.decision.drop == DROP_OVER_BUDGET);

  // Add up the bytes and cells forwarded to the watched target since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charged_bytes <= '0;
      charged_cells <= '0;
    end else if (outcome.valid && forwarded) begin
      charged_bytes <= charged_bytes + LEDGER_BYTES_W'(decided.length);
      charged_cells <= charged_cells + LEDGER_CELLS_W'(decided.cells);
    end
  end

  assign fits_bytes = charged_bytes + LEDGER_BYTES_W'(decided.length) <=
                      LEDGER_BYTES_W'(entry[decided.bank].budget_bytes);
  assign fits_cells = charged_cells + LEDGER_CELLS_W'(decided.cells) <=
                      LEDGER_CELLS_W'(entry[decided.bank].budget_cells);

  // One decision for each frame, at the fixed latency
  always_comb begin
    if (rst_n) begin
      f_decision_aligned : assert (outcome.valid == decided.valid);
    end
  end

  // Forward a frame only within the budget of its target, and refuse one only past it
  always_comb begin
    if (rst_n && outcome.valid && forwarded) begin
      f_budget_bytes : assert (fits_bytes);
      f_budget_cells : assert (fits_cells);
    end
    if (rst_n && outcome.valid && refused) begin
      f_budget_refused : assert (!(fits_bytes && fits_cells));
    end
  end

  // Reach second charges in both halves of the count, and a refusal with bit 31 set
  always_comb begin
    if (rst_n && outcome.valid) begin
      c_charged_high : cover (forwarded && watch_target[BCOUNT_W-1] && (charged_bytes != '0));
      c_refused_high : cover (refused && watch_target[BCOUNT_W-1] && (charged_bytes != '0));
      c_charged_low : cover (forwarded && !watch_target[BCOUNT_W-1] && (charged_bytes != '0));
    end
  end
`endif

endmodule
