// Goji-TCQF shared definitions

package gt_pkg;

  // Build options
`ifdef GT_MPLS_ONLY
  localparam bit PE_EN = 1'b0;
  localparam bit IP_EN = 1'b0;
`else
  localparam bit PE_EN = 1'b1;
  localparam bit IP_EN = 1'b1;
`endif

  // Sizes of the default and layout builds
`ifdef GT_LAYOUT_BUILD
  localparam int BUF_CELLS = 1024;
  localparam int FLOWS_PER_PIPE = 128;
`elsif GT_FORMAL_BUILD
  localparam int BUF_CELLS = 16;
  localparam int FLOWS_PER_PIPE = 16;
`else
  localparam int BUF_CELLS = 16384;
  localparam int FLOWS_PER_PIPE = 1024;
`endif

  // Streams
  localparam int NUM_PIPES = 4;
  localparam int NUM_PORTS = 4;
  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_BYTES = KEEP_W;
  localparam int IN_USER_W = 22;
  localparam int OUT_USER_W = 1;
  localparam int PIPE_W = 2;
  localparam int PORT_W = 2;

  // Frame limits in stream bytes (the FCS is added by the MAC)
  localparam int MIN_FRAME_BYTES = 60;
  localparam int MAX_FRAME_BYTES = 9212;
  localparam int LEN_W = 14;
  localparam int MAX_FRAME_BEATS = (MAX_FRAME_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int BEAT_CNT_W = $clog2(MAX_FRAME_BEATS + 1);
  localparam int WIRE_OVERHEAD_BYTES = 24;

  // Cell buffer
  localparam int NUM_GROUPS = 4;
  localparam int GROUP_W = 2;
  localparam int BEATS_PER_CELL = 4;
  localparam int POS_W = 2;
  localparam int CELL_BYTES = BEATS_PER_CELL * BEAT_BYTES;
  localparam int GROUP_ROWS = BUF_CELLS / NUM_GROUPS;
  localparam int ROW_W = $clog2(GROUP_ROWS);
  localparam int CELL_W = GROUP_W + ROW_W;
  localparam int CELL_CNT_W = $clog2(BUF_CELLS + 1);
  localparam int MAX_FRAME_CELLS = (MAX_FRAME_BEATS + BEATS_PER_CELL - 1) / BEATS_PER_CELL + 1;
  localparam int FRAME_CELLS_W = $clog2(MAX_FRAME_CELLS + 1);
  localparam int WINDOW_CLOCKS = 4;

  // SECDED
  localparam int ECC_DATA_W = 64;
  localparam int ECC_CODE_W = 72;
  localparam int DATA_LANES = DATA_W / ECC_DATA_W;
  localparam int BEAT_STORE_W = DATA_LANES * ECC_CODE_W;

  // SECDED (Hsiao) sizes and check matrix
  localparam int SECDED_MAX_CHECK_W = 10;

  // Return the check bits needed for data_w: odd-weight columns of weight 3 or more must cover it
  function automatic int secded_check_w(input int data_w);
    int check_w;
    check_w = 4;
    while ((2 ** (check_w - 1)) - check_w < data_w) begin
      check_w++;
    end
    return check_w;
  endfunction

  function automatic int secded_code_w(input int data_w);
    return data_w + secded_check_w(data_w);
  endfunction

  // Return the check-matrix column of one data bit, weight 3 columns first
  function automatic logic [SECDED_MAX_CHECK_W-1:0] secded_column(input int data_w,
                                                                  input int index);
    int check_w;
    int column;
    check_w = secded_check_w(data_w);
    column = 0;
    for (int weight = 3; weight <= check_w; weight += 2) begin
      for (int value = 0; value < 2 ** check_w; value++) begin
        if ($countones(value) == weight) begin
          if (column == index) begin
            return SECDED_MAX_CHECK_W'(value);
          end
          column++;
        end
      end
    end
    return '0;
  endfunction

  // Sideband fields
  localparam int NUM_IFS = 64;
  localparam int IF_W = 6;
  localparam int FLOW_W = 10;
  localparam int FLOW_IDX_W = $clog2(FLOWS_PER_PIPE);
  localparam int CLASS_W = 4;
  localparam int NUM_BE_CLASSES = 8;
  localparam int BE_CLASS_W = 3;

  typedef enum logic [CLASS_W-1:0] {
    CLASS_BE0     = 4'd0,
    CLASS_BE7     = 4'd7,
    CLASS_TRANSIT = 4'd8,
    CLASS_PE      = 4'd9
  } class_e;

  // tuser of an ingress pipe, sampled on the first beat
  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [FLOW_W-1:0]  flow;
    logic [IF_W-1:0]    iface;
    logic [PORT_W-1:0]  port;
  } in_user_t;

  // Cycles and time
  localparam int MIN_N = 3;
  localparam int MAX_N = 8;
  localparam int N_W = 4;
  localparam int CYCLE_W = 3;
  localparam int TAG_W = 4;
  localparam int BCOUNT_W = 32;
  localparam int TIME_W = 64;
  localparam int FRAC_W = 16;
  localparam int TC_W = 15;
  localparam int MIN_TC_NS = 2000;
  localparam int MAX_TC_NS = 20000;
  localparam int DIVIDE_MAX_CLOCKS = 80;
  localparam int REMAIN_W = 16;

  // Queues
  localparam int QUEUES_PER_PORT = 16;
  localparam int NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam int QIDX_W = 4;
  localparam int QID_W = PORT_W + QIDX_W;

  // Queue within a port: cycle queues 0..7 (index = cycle ID), best-effort queues 8..15 (8 + class)
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic              best_effort;
    logic [2:0]        index;
  } qid_t;

  // Tag field of a frame, located by the parser
  typedef enum logic [1:0] {
    TAG_NONE = 2'd0,
    TAG_MPLS = 2'd1,
    TAG_IPV4 = 2'd2,
    TAG_IPV6 = 2'd3
  } tag_kind_e;

  // Offset is the byte offset of the MPLS label or of the IP header, always below 128
  localparam int TAG_OFFSET_W = 7;
  typedef struct packed {
    tag_kind_e                kind;
    logic [TAG_OFFSET_W-1:0]  offset;
  } tag_loc_t;

  // Drop reasons, as counted per port
  typedef enum logic [4:0] {
    DROP_NONE            = 5'd0,
    DROP_RUNT            = 5'd1,
    DROP_GIANT           = 5'd2,
    DROP_BAD_KEEP        = 5'd3,
    DROP_BAD_CLASS       = 5'd4,
    DROP_NO_TAG          = 5'd5,
    DROP_PE_NOT_BUILT    = 5'd6,
    DROP_IP_NOT_BUILT    = 5'd7,
    DROP_OVER_CONTRACT   = 5'd8,
    DROP_FLOW_PORT       = 5'd9,
    DROP_LATE            = 5'd10,
    DROP_EARLY           = 5'd11,
    DROP_OVER_BUDGET     = 5'd12,
    DROP_IF_DISABLED     = 5'd13,
    DROP_IF_WRONG_PIPE   = 5'd14,
    DROP_RESERVE_FULL    = 5'd15,
    DROP_POOL_FULL       = 5'd16,
    DROP_CLASS_THRESHOLD = 5'd17,
    DROP_BOUNDARY        = 5'd18,
    DROP_STALE           = 5'd19,
    DROP_PTP_STEP        = 5'd20,
    DROP_PORT_DISABLED   = 5'd21
  } drop_reason_e;
  localparam int NUM_DROP_REASONS = 22;

  // Parser result, one per frame
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [IF_W-1:0]    iface;
    logic [FLOW_W-1:0]  flow;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   length;
    logic [CYCLE_W-1:0] in_cycle;
    tag_loc_t           tag_loc;
    drop_reason_e       drop;
  } parse_result_t;

  // Forwarding decision of the mapper or the regulator, one per frame
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [IF_W-1:0]       iface;
    logic [FLOW_W-1:0]     flow;
    logic                  detnet;
    logic [2:0]            index;
    logic [TAG_W-1:0]      tag;
    logic [LEN_W-1:0]      length;
    tag_loc_t              tag_loc;
    drop_reason_e          drop;
  } decision_t;

  // Cells of one stored frame, from its write lane
  typedef struct packed {
    logic [CELL_W-1:0]        head_cell;
    logic [POS_W-1:0]         start_pos;
    logic [POS_W-1:0]         first_beats_m1;
    logic [FRAME_CELLS_W-1:0] cells;
  } wframe_t;

  // Frame descriptor held in the queues
  typedef struct packed {
    logic [CELL_W-1:0]        head_cell;
    logic [POS_W-1:0]         start_pos;
    logic [POS_W-1:0]         first_beats_m1;
    logic [FRAME_CELLS_W-1:0] cells;
    logic [LEN_W-1:0]         length;
    logic [TAG_W-1:0]         tag;
    tag_loc_t                 tag_loc;
    logic                     detnet;
  } desc_t;
  localparam int DESC_W = $bits(desc_t);

  // Accounts a cell can be charged to
  typedef enum logic [1:0] {
    ACCT_INFLIGHT = 2'd0,
    ACCT_RESERVE  = 2'd1,
    ACCT_SHARED   = 2'd2,
    ACCT_RECLAIM  = 2'd3
  } acct_kind_e;

  typedef struct packed {
    acct_kind_e              kind;
    logic [PORT_W-1:0]       port;
    logic [BE_CLASS_W-1:0]   cls;
  } acct_t;

  // Rewrite applied on egress
  typedef enum logic [1:0] {
    REWRITE_NONE    = 2'd0,
    REWRITE_CYCLE   = 2'd1,
    REWRITE_DEMOTED = 2'd2
  } rewrite_e;

  // Scheduler commit to the read lane
  typedef struct packed {
    desc_t              desc;
    acct_t              acct;
    logic [CYCLE_W-1:0] cycle_id;
    rewrite_e           rewrite;
    logic               discard;
  } commit_t;

  // Egress transmit model, in sixteenths of a byte time
  localparam int MODEL_W = 26;

  // Commit log entry, scheduler to rewriter, one per frame sent to the read lane
  typedef struct packed {
    logic [LEN_W-1:0]   length;
    logic [MODEL_W-1:0] wire_time;
    logic               check;
    logic [TAG_W-1:0]   tag;
    logic [1:0]         step_gen;
    logic               bank;
    rewrite_e           rewrite;
    logic               early;
  } depart_log_t;

  // Frame metadata from the read lane to the rewriter, valid with the first beat
  typedef struct packed {
    tag_loc_t           tag_loc;
    logic [CYCLE_W-1:0] cycle_id;
    rewrite_e           rewrite;
  } egress_meta_t;

  // Queue operations requested by a scheduler
  typedef enum logic [1:0] {
    DEQ_SEND   = 2'd0,
    DEQ_DROP   = 2'd1,
    DEQ_DEMOTE = 2'd2
  } deq_op_e;

  // Configuration widths
  localparam int RESERVE_W = CELL_CNT_W;
  localparam int BUDGET_BYTES_W = 24;
  localparam int BUDGET_CELLS_W = 14;
  localparam int QUANTUM_W = 16;
  localparam int DSCP_W = 6;
  localparam int ALPHA_W = 4;

  // Interface table entry [interface][port]; tag mode 0..3 is the MPLS depth, 4 is DSCP
  typedef struct packed {
    logic                      enable;
    logic [2:0]                tag_mode;
    logic [CYCLE_W-1:0]        offset;
    logic [BUDGET_BYTES_W-1:0] budget_bytes;
    logic [BUDGET_CELLS_W-1:0] budget_cells;
  } iface_entry_t;
  localparam logic [2:0] TAG_MODE_DSCP = 3'd4;

  // Flow contract, per cycle
  typedef struct packed {
    logic [BUDGET_BYTES_W-1:0] contract_bytes;
    logic [BUDGET_CELLS_W-1:0] contract_cells;
  } flow_entry_t;

  // Wire time of one byte in fs (80,000 at 100 Gb/s)
  localparam int BYTE_TIME_W = 20;

  // Banked per-port schedule and egress settings
  typedef struct packed {
    logic [N_W-1:0]                          n;
    logic [TC_W-1:0]                         tc_ns;
    logic [TIME_W-1:0]                       phase_ns;
    logic [CYCLE_W-1:0]                      dmin;
    logic [CYCLE_W-1:0]                      dmax;
    logic [CYCLE_W-1:0]                      pe_dmin;
    logic [CYCLE_W-1:0]                      pe_lookahead;
    logic [15:0]                             guard_ns;
    logic [15:0]                             allowance_ns;
    logic [15:0]                             lead_ns;
    logic [7:0]                              overhead_bytes;
    logic [BYTE_TIME_W-1:0]                  byte_time_fs;
    logic [NUM_BE_CLASSES-1:0][QUANTUM_W-1:0] quantum;
    logic                                    boundary_demote;
    logic [BE_CLASS_W-1:0]                   demote_class;
    logic [2:0]                              demote_tc;
    logic [DSCP_W-1:0]                       demote_dscp;
    logic [MAX_N-1:0][DSCP_W-1:0]            cycle_to_dscp;
    logic [63:0][CYCLE_W:0]                  dscp_to_cycle;
  } port_cfg_t;

  // Plain (unbanked) settings
  typedef struct packed {
    logic [NUM_PORTS-1:0]                     port_enable;
    logic [NUM_PORTS-1:0][RESERVE_W-1:0]      reserve_cells;
    logic [RESERVE_W-1:0]                     shared_cells;
    logic [NUM_BE_CLASSES-1:0][ALPHA_W-1:0]   alpha_log2;
    logic [NUM_IFS-1:0][PIPE_W-1:0]           iface_pipe;
  } global_cfg_t;

  // alpha = 2 ** (alpha_log2 - 6): code 0 is 1/64, code 9 is 8
  localparam int ALPHA_BIAS = 6;

  // Memories that take error injection
  typedef enum logic [2:0] {
    MEM_DATA      = 3'd0,
    MEM_LINK      = 3'd1,
    MEM_FREE      = 3'd2,
    MEM_BLOCK     = 3'd3,
    MEM_TABLE     = 3'd4,
    MEM_HEAD      = 3'd6,
    MEM_WRITEBACK = 3'd7
  } mem_sel_e;

  // Table access from the register block
  typedef enum logic [2:0] {
    TBL_IFACE = 3'd0,
    TBL_FLOW  = 3'd1,
    TBL_FLOW_PORT = 3'd2
  } table_e;

  // Control port
  localparam int AXIL_ADDR_W = 20;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int COUNTER_W = 64;

  // Fixed latencies, in clocks, from the clock a frame's last beat is accepted
  localparam int LAT_PARSE = 3;
  localparam int LAT_WFRAME = 2;
  localparam int LAT_DECISION = 8;

  // Write-lane staging: beats and frames held, open slots its history may refuse a short frame,
  // and clocks after its verdict, before it is forced
  localparam int STAGE_BEATS = 32;
  localparam int STAGE_FRAMES = 32;
  localparam int WAIT_LIMIT = 5;
  localparam int AGE_LIMIT = 12;

  // Rows every group's free list keeps before the write lanes stop taking beats, so that every
  // staged beat of the four lanes finds its cell
`ifdef GT_FORMAL_BUILD
  localparam int FREE_FLOOR = 0;
`else
  localparam int FREE_FLOOR = NUM_PIPES * (STAGE_BEATS + 6);
`endif

  // Clocks from a verdict to its placement record at the latest, and from the last beat to the
  // enqueue of an admitted frame
  localparam int PLACE_LIMIT = 81;
  localparam int LAT_ENQUEUE = 96;

  // Clocks from a read-modify-write request to its read data
  localparam int RMW_LATENCY = 2;

endpackage
