  // Device under test and its status

  localparam int STORE_LATENCY = LAT_WFRAME;
  localparam int INIT_CLOCKS = 32;
  localparam int INIT_CLOCKS_MAX = INIT_CLOCKS + 8;
  localparam int POOL_CELLS = 8;
  localparam int POOLED_CELLS = NUM_PIPES * POOL_CELLS;
  localparam int LOW_GROUP_CELLS = FREE_FLOOR + POOLED_CELLS + 16;
  localparam int FILL_SLACK_CELLS = NUM_GROUPS * LOW_GROUP_CELLS;
  localparam int COMMIT_MIN_DELAY = 2;
  localparam int FIRST_BEAT_MAX = 40;
  localparam int BACKLOG_LIMIT = 16;
  localparam int ECC_CORRECTED_W = 12;
  localparam int ECC_FATAL_W = 8;

  typedef struct {
    longint corrected;
    longint uncorrectable;
    longint fatal;
  } ecc_counts_t;

  logic                       dut_init_done;
  logic [ECC_CORRECTED_W-1:0] dut_ecc_corrected;
  logic [NUM_PORTS-1:0]       dut_ecc_uncorrectable;
  logic [ECC_FATAL_W-1:0]     dut_ecc_fatal;

  gt_buffer_manager dut (
      .clk(clk),
      .rst_n(rst_n),
      .ingress(pipe_if),
      .store(store_if),
      .cells(cell_if),
      .commit(commit_if),
      .egress(egress_if),
      .reclaim(reclaim_if),
      .cfg(cfg_if),
      .init_done(dut_init_done),
      .ecc_corrected(dut_ecc_corrected),
      .ecc_uncorrectable(dut_ecc_uncorrectable),
      .ecc_fatal(dut_ecc_fatal)
  );

  assign cfg_if.init_done = dut_init_done;

  // Count the error pulses per bit
  longint corrected_pulses[ECC_CORRECTED_W];
  longint uncorrectable_pulses[NUM_PORTS];
  longint fatal_pulses[ECC_FATAL_W];

  always @(posedge clk) begin
    if (rst_n && init_seen) begin
      for (int b = 0; b < ECC_CORRECTED_W; b++) if (dut_ecc_corrected[b] === 1'b1) corrected_pulses[b]++;
      for (int b = 0; b < NUM_PORTS; b++)
        if (dut_ecc_uncorrectable[b] === 1'b1) uncorrectable_pulses[b]++;
      for (int b = 0; b < ECC_FATAL_W; b++) if (dut_ecc_fatal[b] === 1'b1) fatal_pulses[b]++;
    end
  end

  function automatic ecc_counts_t dut_ecc_counts();
    ecc_counts_t counts;
    counts.corrected = 0;
    counts.uncorrectable = 0;
    counts.fatal = 0;
    foreach (corrected_pulses[b]) counts.corrected += corrected_pulses[b];
    foreach (uncorrectable_pulses[b]) counts.uncorrectable += uncorrectable_pulses[b];
    foreach (fatal_pulses[b]) counts.fatal += fatal_pulses[b];
    return counts;
  endfunction

  function automatic int dut_free_group(int group);
    return int'(cell_if.group_free[group]);
  endfunction

  function automatic int dut_free_total();
    int sum;
    sum = 0;
    for (int g = 0; g < NUM_GROUPS; g++) sum += int'(cell_if.group_free[g]);
    return sum;
  endfunction

  // A lane may stall for cells only when a group is down to the free-list floor and the pools
  function automatic bit stall_predicted(int w);
    for (int g = 0; g < NUM_GROUPS; g++) if (dut_free_group(g) <= LOW_GROUP_CELLS) return 1;
    return 0;
  endfunction

  // Settings the buffer manager reads
  task automatic cfg_defaults();
    cfg_if.port_cfg       = '0;
    cfg_if.global_cfg     = '0;
    cfg_if.swap_arm       = '0;
    cfg_if.swap_bcount    = '0;
    cfg_if.iface_enable   = '0;
    cfg_if.iface_tag_mode = '0;
    cfg_if.inject_valid   = 1'b0;
    cfg_if.inject_mem     = MEM_DATA;
    cfg_if.inject_double  = 1'b0;
  endtask
