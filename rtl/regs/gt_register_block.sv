// Register block

module gt_register_block
  import gt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Units
    gt_cfg_if.regs       cfg,
    gt_cycle_if.user     cycle,
    gt_table_if.regs     iface_table[NUM_PIPES],
    gt_table_if.regs     flow_table [NUM_PIPES],
    gt_counter_if.regs   counters,
    gt_occupancy_if.regs occupancy,

    // Timer events
    input  logic [NUM_PORTS-1:0] swap_event,
    input  logic [NUM_PORTS-1:0] swap_break,
    input  logic [NUM_PORTS-1:0] resync_event,
    output logic                 irq
);

  // Responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Global registers
  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_BUILD = 8'h04;
  localparam logic [7:0] REG_INIT_STATUS = 8'h08;
  localparam logic [7:0] REG_PORT_ENABLE = 8'h0C;
  localparam logic [7:0] REG_IRQ_STATUS = 8'h10;
  localparam logic [7:0] REG_IRQ_MASK = 8'h14;
  localparam logic [7:0] REG_INJECT = 8'h18;
  localparam logic [7:0] REG_SHARED_CELLS = 8'h1C;
  localparam logic [7:0] REG_RESERVE_CELLS = 8'h20;
  localparam logic [7:0] REG_ALPHA = 8'h30;
  localparam logic [7:0] REG_IFACE_PIPE = 8'h40;
  localparam logic [31:0] ID_VALUE = 32'h4754_4346;
  localparam logic [2:0] INJECT_ERROR_EVENTS = 3'd5;

  // Error status and occupancy, offsets within 0x00200
  localparam logic [7:0] OCC_ERROR_STATUS = 8'h00;
  localparam logic [7:0] OCC_ERROR_MASK = 8'h04;
  localparam logic [7:0] OCC_HEALTH = 8'h08;
  localparam logic [7:0] OCC_FREE_CELLS = 8'h10;
  localparam logic [7:0] OCC_RESERVE_USED = 8'h20;
  localparam logic [7:0] OCC_RECLAIM_USED = 8'h30;
  localparam logic [7:0] OCC_SHARED_USED = 8'h40;
  localparam logic [7:0] OCC_IN_FLIGHT = 8'h44;
  localparam logic [7:0] OCC_BLOCKS_USED = 8'h48;
  localparam logic [7:0] OCC_GROUP_FLOOR = 8'h4C;
  localparam logic [7:0] OCC_CLASS_USED = 8'h80;
  localparam int ERROR_W = 4;
  localparam int HEALTH_W = 3;
  localparam int ACCT_W = CELL_CNT_W + 2;

  // Swap control, per port
  localparam logic [2:0] SWAP_CTRL = 3'd0;
  localparam logic [2:0] SWAP_TARGET = 3'd1;
  localparam logic [2:0] SWAP_PORT_STATUS = 3'd2;
  localparam logic [2:0] SWAP_BCOUNT = 3'd3;

  // Banked port settings, word offsets within a bank
  localparam logic [9:0] PORT_CYCLE = 10'h000;
  localparam logic [9:0] PORT_PHASE_LO = 10'h004;
  localparam logic [9:0] PORT_PHASE_HI = 10'h008;
  localparam logic [9:0] PORT_WINDOW = 10'h00C;
  localparam logic [9:0] PORT_GUARD = 10'h010;
  localparam logic [9:0] PORT_LEAD = 10'h014;
  localparam logic [9:0] PORT_WIRE = 10'h018;
  localparam logic [9:0] PORT_BOUNDARY = 10'h01C;
  localparam logic [9:0] PORT_QUANTUM = 10'h020;
  localparam logic [9:0] PORT_CYCLE_TO_DSCP = 10'h040;
  localparam logic [9:0] PORT_DSCP_TO_CYCLE = 10'h100;

  // Interrupt status bits
  localparam int IRQ_SWAP = 4;
  localparam int IRQ_ECC_CORRECTED = 8;
  localparam int IRQ_ECC_DATA = 9;
  localparam int IRQ_ECC_FATAL = 10;
  localparam int IRQ_INIT_DONE = 11;
  localparam int IRQ_W = 12;

  // Flow tables of pipe q at 0x40000 + 0x10000q: contracts at 0x2000 per bank and
  // 8 per flow, bindings at 0x4000 + 4 per flow
  localparam int FLOW_FIELD_W = 10;
  localparam logic [FLOW_FIELD_W:0] FLOW_LIMIT = (FLOW_FIELD_W + 1)'(FLOWS_PER_PIPE);
  localparam int CONTRACT_CELLS_LSB = 0;
  localparam int CONTRACT_BYTES_LSB = BUDGET_CELLS_W;
  localparam int CONTRACT_W = BUDGET_CELLS_W + BUDGET_BYTES_W;

  localparam int ENTRY_ADDR_W = 1 + IF_W + PORT_W;
  localparam int NUM_SHADOW = 2 * NUM_IFS * NUM_PORTS;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_PLAIN,
    REGION_IFACE,
    REGION_FLOW,
    REGION_COUNTER
  } region_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_APPLY,
    ST_TABLE,
    ST_SHADOW,
    ST_FLOW,
    ST_COUNTER
  } state_e;

  // Interface table entry fields kept in the shadow RAM
  typedef struct packed {
    logic [CYCLE_W-1:0]        offset;
    logic [BUDGET_BYTES_W-1:0] budget_bytes;
    logic [BUDGET_CELLS_W-1:0] budget_cells;
  } shadow_entry_t;

  // State shown by plain registers besides the settings
  typedef struct packed {
    logic                               init_done;
    logic [IRQ_W-1:0]                   irq_status;
    logic [IRQ_W-1:0]                   irq_mask;
    logic [2:0]                         inject_mem;
    logic                               inject_double;
    logic [NUM_PORTS-1:0]               running;
    logic [NUM_PORTS-1:0]               bank;
    logic [NUM_PORTS-1:0][CYCLE_W-1:0]  cycle_id;
    logic [NUM_PORTS-1:0][N_W-1:0]      n;
    logic [NUM_PORTS-1:0][BCOUNT_W-1:0] bcount;
  } status_t;

  // Error status and occupancy, sampled every clock
  typedef struct packed {
    logic [NUM_GROUPS-1:0][ROW_W:0]                       group_free;
    logic [NUM_PORTS-1:0][ACCT_W-1:0]                     reserve_used;
    logic [NUM_PORTS-1:0][ACCT_W-1:0]                     reclaim_used;
    logic [ACCT_W-1:0]                                    shared_used;
    logic [ACCT_W-1:0]                                    inflight;
    logic [15:0]                                          blocks_used;
    logic [CELL_CNT_W-1:0]                                group_floor;
    logic [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] class_used;
  } occupancy_t;

  // Plain register result
  typedef struct packed {
    logic                   hit;
    logic [AXIL_DATA_W-1:0] data;
  } plain_read_t;

  // Held AXI4-Lite requests
  logic                                                         aw_held;
  logic          [   AXIL_ADDR_W-1:0]                           aw_addr;
  logic                                                         w_held;
  logic          [   AXIL_DATA_W-1:0]                           w_data;
  logic          [   AXIL_STRB_W-1:0]                           w_strb;
  logic                                                         ar_held;
  logic          [   AXIL_ADDR_W-1:0]                           ar_addr;

  // Access engine
  state_e                                                       state;
  logic                                                         serving_write;
  logic                                                         write_ready;
  logic                                                         read_ready;
  logic                                                         start_write;
  logic                                                         start_read;
  region_e                                                      write_region;
  region_e                                                      read_region;
  logic                                                         write_table_word;
  logic                                                         write_contract;
  logic                                                         write_binding;
  logic                                                         read_contract;
  logic                                                         read_binding;
  logic                                                         write_flow_access;
  logic                                                         write_flow_stage;
  logic                                                         read_flow_access;
  plain_read_t                                                  write_old;
  plain_read_t                                                  read_plain;
  status_t                                                      status;
  logic          [   AXIL_DATA_W-1:0]                           write_merged;
  logic          [   AXIL_DATA_W-1:0]                           strobe_mask;
  logic                                                         plain_write;
  logic                                                         apply_write;
  logic          [   AXIL_DATA_W-1:0]                           apply_data;
  logic          [   AXIL_DATA_W-1:0]                           high_latch;

  // Settings
  port_cfg_t     [     NUM_PORTS-1:0][           1:0]           port_cfg;
  global_cfg_t                                                  global_cfg;
  logic          [     NUM_PORTS-1:0]                           swap_arm;
  logic          [     NUM_PORTS-1:0][  BCOUNT_W-1:0]           swap_bcount;
  logic          [       NUM_IFS-1:0][ NUM_PORTS-1:0][1:0]      iface_enable;
  logic          [       NUM_IFS-1:0][ NUM_PORTS-1:0][1:0][2:0] iface_tag_mode;
  logic                                                         inject_valid;
  mem_sel_e                                                     inject_mem;
  logic                                                         inject_double;

  // Interface table writes
  logic                                                         staged_enable;
  logic          [               2:0]                           staged_tag_mode;
  logic          [       CYCLE_W-1:0]                           staged_offset;
  logic          [BUDGET_CELLS_W-1:0]                           staged_cells;
  iface_entry_t                                                 table_entry;
  logic                                                         table_bank;
  logic          [          IF_W-1:0]                           table_iface;
  logic          [        PORT_W-1:0]                           table_port;
  logic          [     NUM_PIPES-1:0]                           table_pending;
  logic          [     NUM_PIPES-1:0]                           table_ack;
  logic                                                         shadow_write;
  shadow_entry_t                                                shadow_wr_data;
  logic                                                         shadow_read;
  shadow_entry_t                                                shadow_rd_data;
  logic          [  ENTRY_ADDR_W-1:0]                           shadow_rd_addr;
  logic          [  ENTRY_ADDR_W-1:0]                           shadow_rd_addr_q;

  // Flow table accesses
  logic          [BUDGET_CELLS_W-1:0]                           staged_contract_cells;
  logic                                                         flow_req;
  logic                                                         flow_write;
  table_e                                                       flow_sel;
  logic                                                         flow_bank;
  logic          [    FLOW_IDX_W-1:0]                           flow_index;
  logic          [        PIPE_W-1:0]                           flow_pipe;
  logic          [              63:0]                           flow_wdata;
  logic                                                         flow_high;
  logic          [     NUM_PIPES-1:0]                           flow_acks;
  logic          [     NUM_PIPES-1:0][CONTRACT_W-1:0]           flow_rdatas;
  logic                                                         flow_ack;
  logic          [    CONTRACT_W-1:0]                           flow_rdata;

  // Error status and occupancy
  occupancy_t                                                   occupancy_q;
  logic          [      HEALTH_W-1:0]                           health_q;
  logic          [       ERROR_W-1:0]                           error_status;
  logic          [       ERROR_W-1:0]                           error_mask;
  logic          [       ERROR_W-1:0]                           error_clear;
  logic                                                         error_test;

  // Interrupts
  logic          [         IRQ_W-1:0]                           irq_status;
  logic          [         IRQ_W-1:0]                           irq_mask;
  logic          [         IRQ_W-1:0]                           irq_set;
  logic          [         IRQ_W-1:0]                           irq_clear;
  logic                                                         init_seen;

  // Find the region of an address
  function automatic region_e region_of(input logic [AXIL_ADDR_W-1:7] address);
    if (address[19:8] == 12'h000) begin
      return REGION_PLAIN;
    end else if (address[19:7] == 13'h0002) begin
      return REGION_PLAIN;
    end else if (address[19:8] == 12'h002) begin
      return REGION_PLAIN;
    end else if (address[19:13] == 7'h08) begin
      return REGION_PLAIN;
    end else if ((address[19:13] == 7'h10) && !address[11]) begin
      return REGION_IFACE;
    end else if (PE_EN && (address[19:18] == 2'b01)) begin
      return REGION_FLOW;
    end else if (address[19]) begin
      return REGION_COUNTER;
    end
    return REGION_NONE;
  endfunction

  // Find whether a flow-table address names a contract word or a binding of a built flow
  function automatic logic flow_contract_of(input logic [1:0] page,
                                            input logic [FLOW_FIELD_W-1:0] flow);
    return (page == 2'b00) && ((FLOW_FIELD_W + 1)'(flow) < FLOW_LIMIT);
  endfunction

  function automatic logic flow_binding_of(input logic [3:0] page,
                                           input logic [FLOW_FIELD_W-1:0] flow);
    return (page == 4'b0100) && ((FLOW_FIELD_W + 1)'(flow) < FLOW_LIMIT);
  endfunction

  // Read one word of a port's banked settings
  function automatic plain_read_t port_word(input port_cfg_t settings, input logic [9:0] offset);
    plain_read_t result;
    result.hit  = 1'b1;
    result.data = '0;
    if (offset[9:8] == PORT_DSCP_TO_CYCLE[9:8]) begin
      result.data[CYCLE_W:0] = settings.dscp_to_cycle[offset[7:2]];
    end else if ((offset >= PORT_CYCLE_TO_DSCP) && (offset < PORT_CYCLE_TO_DSCP + 10'h020)) begin
      result.data[DSCP_W-1:0] = settings.cycle_to_dscp[offset[4:2]];
    end else if ((offset >= PORT_QUANTUM) && (offset < PORT_CYCLE_TO_DSCP)) begin
      result.data[QUANTUM_W-1:0] = settings.quantum[offset[4:2]];
    end else begin
      case (offset)
        PORT_CYCLE: begin
          result.data[N_W-1:0] = settings.n;
          result.data[30:16]   = settings.tc_ns;
        end
        PORT_PHASE_LO: result.data = settings.phase_ns[31:0];
        PORT_PHASE_HI: result.data = settings.phase_ns[63:32];
        PORT_WINDOW: begin
          result.data[2:0]   = settings.dmin;
          result.data[10:8]  = settings.dmax;
          result.data[18:16] = settings.pe_dmin;
          result.data[26:24] = settings.pe_lookahead;
        end
        PORT_GUARD:    result.data = {settings.allowance_ns, settings.guard_ns};
        PORT_LEAD:     result.data[15:0] = settings.lead_ns;
        PORT_WIRE: begin
          result.data[7:0]   = settings.overhead_bytes;
          result.data[31:12] = settings.byte_time_fs;
        end
        PORT_BOUNDARY: begin
          result.data[0]     = settings.boundary_demote;
          result.data[6:4]   = settings.demote_class;
          result.data[10:8]  = settings.demote_tc;
          result.data[21:16] = settings.demote_dscp;
        end
        default:       result.hit = 1'b0;
      endcase
    end
    return result;
  endfunction

  // Write one word of a port's banked settings
  function automatic port_cfg_t port_update(input port_cfg_t settings, input logic [9:0] offset,
                                            input logic [AXIL_DATA_W-1:0] data);
    port_cfg_t result;
    result = settings;
    if (offset[9:8] == PORT_DSCP_TO_CYCLE[9:8]) begin
      result.dscp_to_cycle[offset[7:2]] = data[CYCLE_W:0];
    end else if ((offset >= PORT_CYCLE_TO_DSCP) && (offset < PORT_CYCLE_TO_DSCP + 10'h020)) begin
      result.cycle_to_dscp[offset[4:2]] = data[DSCP_W-1:0];
    end else if ((offset >= PORT_QUANTUM) && (offset < PORT_CYCLE_TO_DSCP)) begin
      result.quantum[offset[4:2]] = data[QUANTUM_W-1:0];
    end else begin
      case (offset)
        PORT_CYCLE: begin
          result.n     = data[N_W-1:0];
          result.tc_ns = data[30:16];
        end
        PORT_PHASE_LO: result.phase_ns[31:0] = data;
        PORT_PHASE_HI: result.phase_ns[63:32] = data;
        PORT_WINDOW: begin
          result.dmin         = data[2:0];
          result.dmax         = data[10:8];
          result.pe_dmin      = data[18:16];
          result.pe_lookahead = data[26:24];
        end
        PORT_GUARD: begin
          result.guard_ns     = data[15:0];
          result.allowance_ns = data[31:16];
        end
        PORT_LEAD:     result.lead_ns = data[15:0];
        PORT_WIRE: begin
          result.overhead_bytes = data[7:0];
          result.byte_time_fs   = data[31:12];
        end
        PORT_BOUNDARY: begin
          result.boundary_demote = data[0];
          result.demote_class    = data[6:4];
          result.demote_tc       = data[10:8];
          result.demote_dscp     = data[21:16];
        end
        default:       ;
      endcase
    end
    return result;
  endfunction

  // Read any plain register
  function automatic plain_read_t plain_word(
      input logic [AXIL_ADDR_W-1:0] address, input status_t shown,
      input port_cfg_t [NUM_PORTS-1:0][1:0] settings, input global_cfg_t globals,
      input logic [NUM_PORTS-1:0] arm, input logic [NUM_PORTS-1:0][BCOUNT_W-1:0] target);
    plain_read_t result;
    logic [PORT_W-1:0] port;
    result.hit  = 1'b0;
    result.data = '0;
    if (address[19:8] == 12'h000) begin
      result.hit = 1'b1;
      case (address[7:0])
        REG_ID: result.data = ID_VALUE;
        REG_BUILD: begin
          result.data[0] = PE_EN;
          result.data[1] = IP_EN;
`ifdef GT_LAYOUT_BUILD
          result.data[2] = 1'b1;
`endif
          result.data[31:16] = 16'(FLOWS_PER_PIPE);
        end
        REG_INIT_STATUS: result.data[0] = shown.init_done;
        REG_PORT_ENABLE: result.data[NUM_PORTS-1:0] = globals.port_enable;
        REG_IRQ_STATUS: result.data[IRQ_W-1:0] = shown.irq_status;
        REG_IRQ_MASK: result.data[IRQ_W-1:0] = shown.irq_mask;
        REG_INJECT: begin
          result.data[3:1] = shown.inject_mem;
          result.data[4]   = shown.inject_double;
        end
        REG_SHARED_CELLS: result.data[RESERVE_W-1:0] = globals.shared_cells;
        REG_RESERVE_CELLS, REG_RESERVE_CELLS + 8'h04, REG_RESERVE_CELLS + 8'h08,
        REG_RESERVE_CELLS + 8'h0C: begin
          result.data[RESERVE_W-1:0] = globals.reserve_cells[address[3:2]];
        end
        REG_ALPHA: result.data = globals.alpha_log2;
        REG_IFACE_PIPE, REG_IFACE_PIPE + 8'h04, REG_IFACE_PIPE + 8'h08, REG_IFACE_PIPE + 8'h0C: begin
          result.data = globals.iface_pipe[address[3:2]*16+:16];
        end
        default: result.hit = 1'b0;
      endcase
    end else if (address[19:7] == 13'h0002) begin
      port = address[6:5];
      result.hit = !address[4];
      case (address[4:2])
        SWAP_CTRL: result.data[0] = arm[port];
        SWAP_TARGET: result.data = target[port];
        SWAP_PORT_STATUS: begin
          result.data[0]    = shown.running[port];
          result.data[1]    = shown.bank[port];
          result.data[6:4]  = shown.cycle_id[port];
          result.data[11:8] = shown.n[port];
        end
        SWAP_BCOUNT: result.data = shown.bcount[port];
        default: result.hit = 1'b0;
      endcase
    end else if (address[19:13] == 7'h08) begin
      result = port_word(settings[address[12:11]][address[10]], address[9:0]);
    end
    return result;
  endfunction

  // Read one word of the error status and occupancy; accounts are sign-extended
  function automatic plain_read_t occupancy_word(
      input logic [7:0] offset, input occupancy_t shown, input logic [ERROR_W-1:0] errors,
      input logic [ERROR_W-1:0] mask, input logic [HEALTH_W-1:0] health);
    plain_read_t result;
    result.hit  = 1'b1;
    result.data = '0;
    if (offset[7] == OCC_CLASS_USED[7]) begin
      result.data = 32'($signed(shown.class_used[offset[6:5]][offset[4:2]]));
    end else if (offset[7:4] == OCC_FREE_CELLS[7:4]) begin
      result.data = 32'(shown.group_free[offset[3:2]]);
    end else if (offset[7:4] == OCC_RESERVE_USED[7:4]) begin
      result.data = 32'($signed(shown.reserve_used[offset[3:2]]));
    end else if (offset[7:4] == OCC_RECLAIM_USED[7:4]) begin
      result.data = 32'($signed(shown.reclaim_used[offset[3:2]]));
    end else begin
      case (offset)
        OCC_ERROR_STATUS: result.data[ERROR_W-1:0] = errors;
        OCC_ERROR_MASK:   result.data[ERROR_W-1:0] = mask;
        OCC_HEALTH:       result.data[HEALTH_W-1:0] = health;
        OCC_SHARED_USED:  result.data = 32'($signed(shown.shared_used));
        OCC_IN_FLIGHT:    result.data = 32'($signed(shown.inflight));
        OCC_BLOCKS_USED:  result.data[15:0] = shown.blocks_used;
        OCC_GROUP_FLOOR:  result.data = 32'(shown.group_floor);
        default:          result.hit = 1'b0;
      endcase
    end
    return result;
  endfunction

  // Take address and data into holding registers
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready  = rst_n && !w_held;
  assign s_axil_arready = rst_n && !ar_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        aw_held <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        w_held <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        ar_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Choose the next access: a write first, unless it is a table write waiting for initialization
  assign write_region = region_of(aw_addr[AXIL_ADDR_W-1:7]);
  assign read_region = region_of(ar_addr[AXIL_ADDR_W-1:7]);
  assign write_table_word = (write_region == REGION_IFACE) && aw_addr[2];
  assign write_contract = flow_contract_of(aw_addr[15:14], aw_addr[12:3]);
  assign write_binding = flow_binding_of(aw_addr[15:12], aw_addr[11:2]);
  assign read_contract = flow_contract_of(ar_addr[15:14], ar_addr[12:3]);
  assign read_binding = flow_binding_of(ar_addr[15:12], ar_addr[11:2]);
  assign write_flow_access = (write_region == REGION_FLOW)
                           && ((write_contract && aw_addr[2]) || write_binding);
  assign write_flow_stage = (write_region == REGION_FLOW) && write_contract && !aw_addr[2];
  assign read_flow_access = (read_region == REGION_FLOW) && (read_contract || read_binding);
  assign write_ready = aw_held && w_held && !s_axil_bvalid
                     && (!(write_table_word || write_flow_access) || cfg.init_done);
  assign read_ready = ar_held && !s_axil_rvalid && (!read_flow_access || cfg.init_done);
  assign start_write = (state == ST_IDLE) && write_ready;
  assign start_read = (state == ST_IDLE) && !write_ready && read_ready;

  // Merge the write data into the register's value under the strobes
  for (genvar i = 0; i < AXIL_STRB_W; i++) begin : g_strobe
    assign strobe_mask[i*8+:8] = {8{w_strb[i]}};
  end

  assign status = '{
          init_done: cfg.init_done,
          irq_status: irq_status,
          irq_mask: irq_mask,
          inject_mem: inject_mem,
          inject_double: inject_double,
          running: cycle.running,
          bank: cycle.bank,
          cycle_id: cycle.cycle_id,
          n: cycle.n,
          bcount: cycle.bcount
      };
  // Decode the addresses of both accesses
  always_comb begin
    if (aw_addr[19:8] == 12'h002) begin
      write_old = occupancy_word(aw_addr[7:0], occupancy_q, error_status, error_mask, health_q);
    end else begin
      write_old = plain_word(aw_addr, status, port_cfg, global_cfg, swap_arm, swap_bcount);
    end
    if (ar_addr[19:8] == 12'h002) begin
      read_plain = occupancy_word(ar_addr[7:0], occupancy_q, error_status, error_mask, health_q);
    end else begin
      read_plain = plain_word(ar_addr, status, port_cfg, global_cfg, swap_arm, swap_bcount);
    end
  end

  // Sample the units' occupancy once a clock, so reads see flops only
  always_ff @(posedge clk) begin
    occupancy_q.group_free   <= occupancy.group_free;
    occupancy_q.reserve_used <= occupancy.reserve_used;
    occupancy_q.reclaim_used <= occupancy.reclaim_used;
    occupancy_q.shared_used  <= occupancy.shared_used;
    occupancy_q.inflight     <= occupancy.inflight;
    occupancy_q.blocks_used  <= occupancy.blocks_used;
    occupancy_q.group_floor  <= occupancy.group_floor;
    occupancy_q.class_used   <= occupancy.class_used;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      health_q <= '0;
    end else begin
      health_q <= counters.health;
    end
  end
  assign write_merged = (write_old.data & ~strobe_mask) | (w_data & strobe_mask);
  assign plain_write  = start_write && (write_region == REGION_PLAIN) && write_old.hit;

  // Apply a register write one clock after the merge, to keep the read multiplexer and
  // the field decode in separate clocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_write <= 1'b0;
    end else begin
      apply_write <= plain_write;
    end
  end

  always_ff @(posedge clk) begin
    if (plain_write) begin
      apply_data <= write_merged;
    end
  end

  // Run the access engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      serving_write <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
      case (state)
        ST_IDLE: begin
          if (start_write) begin
            serving_write <= 1'b1;
            if ((write_region == REGION_IFACE) && aw_addr[2]) begin
              state <= ST_TABLE;
            end else if (write_flow_access) begin
              state <= ST_FLOW;
            end else if (write_region == REGION_COUNTER) begin
              state <= ST_COUNTER;
            end else begin
              state <= ST_APPLY;
            end
          end else if (start_read) begin
            serving_write <= 1'b0;
            if (read_region == REGION_IFACE) begin
              state <= ST_SHADOW;
            end else if (read_flow_access) begin
              state <= ST_FLOW;
            end else if (read_region == REGION_COUNTER) begin
              state <= ST_COUNTER;
            end else begin
              s_axil_rvalid <= 1'b1;
            end
          end
        end
        ST_APPLY: begin
          state         <= ST_IDLE;
          s_axil_bvalid <= 1'b1;
        end
        ST_TABLE: begin
          if ((table_pending & ~table_ack) == '0) begin
            state         <= ST_IDLE;
            s_axil_bvalid <= 1'b1;
          end
        end
        ST_SHADOW: begin
          state         <= ST_IDLE;
          s_axil_rvalid <= 1'b1;
        end
        ST_FLOW: begin
          if (flow_ack) begin
            state <= ST_IDLE;
            if (serving_write) begin
              s_axil_bvalid <= 1'b1;
            end else begin
              s_axil_rvalid <= 1'b1;
            end
          end
        end
        ST_COUNTER: begin
          if (counters.ack) begin
            state <= ST_IDLE;
            if (serving_write) begin
              s_axil_bvalid <= 1'b1;
            end else begin
              s_axil_rvalid <= 1'b1;
            end
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Write responses
  always_ff @(posedge clk) begin
    if (start_write) begin
      case (write_region)
        REGION_PLAIN: s_axil_bresp <= write_old.hit ? RESP_OKAY : RESP_SLVERR;
        REGION_IFACE: s_axil_bresp <= RESP_OKAY;
        REGION_FLOW:
        s_axil_bresp <= (write_flow_access || write_flow_stage) ? RESP_OKAY : RESP_SLVERR;
        default: s_axil_bresp <= RESP_SLVERR;
      endcase
    end else if ((state == ST_COUNTER) && counters.ack && serving_write) begin
      s_axil_bresp <= counters.hit ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // Read data and responses
  always_ff @(posedge clk) begin
    if (start_read) begin
      s_axil_rdata <= read_plain.data;
      s_axil_rresp <= ((read_region == REGION_PLAIN) && read_plain.hit) || (read_region == REGION_IFACE)
                    || read_flow_access ? RESP_OKAY : RESP_SLVERR;
    end else if (state == ST_SHADOW) begin
      if (ar_addr[2]) begin
        s_axil_rdata <= AXIL_DATA_W'(shadow_rd_data.budget_bytes);
      end else begin
        s_axil_rdata <= '0;
        s_axil_rdata[0] <= iface_enable[shadow_rd_addr_q[IF_W+PORT_W-1:PORT_W]]
                                       [shadow_rd_addr_q[PORT_W-1:0]][shadow_rd_addr_q[ENTRY_ADDR_W-1]];
        s_axil_rdata[6:4] <= iface_tag_mode[shadow_rd_addr_q[IF_W+PORT_W-1:PORT_W]]
                                           [shadow_rd_addr_q[PORT_W-1:0]][shadow_rd_addr_q[ENTRY_ADDR_W-1]];
        s_axil_rdata[10:8] <= shadow_rd_data.offset;
        s_axil_rdata[29:16] <= shadow_rd_data.budget_cells;
      end
    end else if ((state == ST_FLOW) && flow_ack && !serving_write) begin
      s_axil_rdata <= '0;
      if (flow_sel == TBL_FLOW_PORT) begin
        s_axil_rdata[PORT_W-1:0] <= flow_rdata[PORT_W-1:0];
      end else if (flow_high) begin
        s_axil_rdata[BUDGET_BYTES_W-1:0] <= flow_rdata[CONTRACT_BYTES_LSB+:BUDGET_BYTES_W];
      end else begin
        s_axil_rdata[BUDGET_CELLS_W-1:0] <= flow_rdata[CONTRACT_CELLS_LSB+:BUDGET_CELLS_W];
      end
    end else if ((state == ST_COUNTER) && counters.ack && !serving_write) begin
      s_axil_rdata <= ar_addr[2] ? high_latch : counters.data[AXIL_DATA_W-1:0];
      s_axil_rresp <= counters.hit ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // Copy a counter's high word when its low word is read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_latch <= '0;
    end else if ((state == ST_COUNTER) && counters.ack && !serving_write && !ar_addr[2]) begin
      high_latch <= counters.data[COUNTER_W-1:AXIL_DATA_W];
    end
  end

  // Ask the statistics unit for a counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters.req <= 1'b0;
    end else if (start_write && (write_region == REGION_COUNTER)) begin
      counters.req <= 1'b1;
    end else if (start_read && (read_region == REGION_COUNTER)) begin
      counters.req <= 1'b1;
    end else if (counters.ack) begin
      counters.req <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_write) begin
      counters.write <= 1'b1;
      counters.addr  <= aw_addr[AXIL_ADDR_W-1:2];
    end else if (start_read) begin
      counters.write <= 1'b0;
      counters.addr  <= ar_addr[AXIL_ADDR_W-1:2];
    end
  end

  // Update plain registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_cfg    <= '0;
      global_cfg  <= '0;
      swap_arm    <= '0;
      swap_bcount <= '0;
      irq_mask    <= '1;
      inject_mem  <= MEM_DATA;
      inject_double <= 1'b0;
      error_mask  <= '1;
    end else if (apply_write) begin
      if (aw_addr[19:8] == 12'h000) begin
        case (aw_addr[7:0])
          REG_PORT_ENABLE: global_cfg.port_enable <= apply_data[NUM_PORTS-1:0];
          REG_IRQ_MASK: irq_mask <= apply_data[IRQ_W-1:0];
          REG_INJECT: begin
            inject_mem    <= mem_sel_e'(apply_data[3:1]);
            inject_double <= apply_data[4];
          end
          REG_SHARED_CELLS: global_cfg.shared_cells <= apply_data[RESERVE_W-1:0];
          REG_RESERVE_CELLS, REG_RESERVE_CELLS + 8'h04, REG_RESERVE_CELLS + 8'h08,
          REG_RESERVE_CELLS + 8'h0C: begin
            global_cfg.reserve_cells[aw_addr[3:2]] <= apply_data[RESERVE_W-1:0];
          end
          REG_ALPHA: global_cfg.alpha_log2 <= apply_data;
          REG_IFACE_PIPE, REG_IFACE_PIPE + 8'h04, REG_IFACE_PIPE + 8'h08, REG_IFACE_PIPE + 8'h0C: begin
            global_cfg.iface_pipe[aw_addr[3:2]*16+:16] <= apply_data;
          end
          default: ;
        endcase
      end else if (aw_addr[19:8] == 12'h002) begin
        if (aw_addr[7:0] == OCC_ERROR_MASK) begin
          error_mask <= apply_data[ERROR_W-1:0];
        end
      end else if (aw_addr[19:7] == 13'h0002) begin
        case (aw_addr[4:2])
          SWAP_CTRL: swap_arm[aw_addr[6:5]] <= apply_data[0];
          SWAP_TARGET: swap_bcount[aw_addr[6:5]] <= w_data;
          default: ;
        endcase
      end else begin
        port_cfg[aw_addr[12:11]][aw_addr[10]] <=
            port_update(port_cfg[aw_addr[12:11]][aw_addr[10]], aw_addr[9:0], apply_data);
      end
    end
  end

  // Pulse error injection
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_valid <= 1'b0;
    end else begin
      inject_valid <= apply_write && (aw_addr[19:0] == 20'(REG_INJECT)) && apply_data[0];
    end
  end

  // Raise the unit error events once for a test of the reporting path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_test <= 1'b0;
    end else begin
      error_test <= apply_write && (aw_addr[19:0] == 20'(REG_INJECT)) && apply_data[0]
                  && (apply_data[3:1] == INJECT_ERROR_EVENTS);
    end
  end

  assign counters.error_test = error_test;

  // Stage word 0 of an interface entry, write the entry on word 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_enable   <= 1'b0;
      staged_tag_mode <= '0;
      staged_offset   <= '0;
      staged_cells    <= '0;
    end else if (start_write && (write_region == REGION_IFACE) && !aw_addr[2]) begin
      staged_enable   <= w_data[0];
      staged_tag_mode <= w_data[6:4];
      staged_offset   <= w_data[10:8];
      staged_cells    <= w_data[29:16];
    end
  end

  always_ff @(posedge clk) begin
    if (start_write && write_table_word) begin
      table_entry.enable       <= staged_enable;
      table_entry.tag_mode     <= staged_tag_mode;
      table_entry.offset       <= staged_offset;
      table_entry.budget_cells <= staged_cells;
      table_entry.budget_bytes <= w_data[BUDGET_BYTES_W-1:0];
      table_bank               <= aw_addr[12];
      table_iface              <= aw_addr[10:5];
      table_port               <= aw_addr[4:3];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_pending <= '0;
    end else if (start_write && write_table_word) begin
      table_pending <= '1;
    end else begin
      table_pending <= table_pending & ~table_ack;
    end
  end

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_table
    assign iface_table[pipe].req       = table_pending[pipe];
    assign iface_table[pipe].write     = 1'b1;
    assign iface_table[pipe].table_sel = TBL_IFACE;
    assign iface_table[pipe].bank      = table_bank;
    assign iface_table[pipe].addr      = 16'({table_iface, table_port});
    assign iface_table[pipe].wdata     = 64'(table_entry);
    assign table_ack[pipe]             = iface_table[pipe].ack;
  end

  // Stage word 0 of a flow contract, shared by every flow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_contract_cells <= '0;
    end else if (start_write && write_flow_stage) begin
      staged_contract_cells <= w_data[BUDGET_CELLS_W-1:0];
    end
  end

  // Send a flow table access to its pipe's regulator and hold it until the acknowledge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_req <= 1'b0;
    end else if ((start_write && write_flow_access) || (start_read && read_flow_access)) begin
      flow_req <= 1'b1;
    end else if (flow_ack) begin
      flow_req <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_write && write_flow_access) begin
      flow_write <= 1'b1;
      flow_sel   <= write_binding ? TBL_FLOW_PORT : TBL_FLOW;
      flow_bank  <= aw_addr[13];
      flow_index <= write_binding ? aw_addr[2+:FLOW_IDX_W] : aw_addr[3+:FLOW_IDX_W];
      flow_pipe  <= aw_addr[16+:PIPE_W];
      flow_high  <= aw_addr[2];
      flow_wdata <= '0;
      if (write_binding) begin
        flow_wdata[PORT_W-1:0] <= w_data[PORT_W-1:0];
      end else begin
        flow_wdata[CONTRACT_CELLS_LSB+:BUDGET_CELLS_W] <= staged_contract_cells;
        flow_wdata[CONTRACT_BYTES_LSB+:BUDGET_BYTES_W] <= w_data[BUDGET_BYTES_W-1:0];
      end
    end else if (start_read && read_flow_access) begin
      flow_write <= 1'b0;
      flow_sel   <= read_binding ? TBL_FLOW_PORT : TBL_FLOW;
      flow_bank  <= ar_addr[13];
      flow_index <= read_binding ? ar_addr[2+:FLOW_IDX_W] : ar_addr[3+:FLOW_IDX_W];
      flow_pipe  <= ar_addr[16+:PIPE_W];
      flow_high  <= ar_addr[2];
    end
  end

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_flow
    assign flow_table[pipe].req       = flow_req && (flow_pipe == PIPE_W'(pipe));
    assign flow_table[pipe].write     = flow_write;
    assign flow_table[pipe].table_sel = flow_sel;
    assign flow_table[pipe].bank      = flow_bank;
    assign flow_table[pipe].addr      = 16'(flow_index);
    assign flow_table[pipe].wdata     = flow_wdata;
    assign flow_acks[pipe]            = flow_table[pipe].ack;
    assign flow_rdatas[pipe]          = flow_table[pipe].rdata[CONTRACT_W-1:0];
  end

  assign flow_ack   = flow_req && flow_acks[flow_pipe];
  assign flow_rdata = flow_rdatas[flow_pipe];

  // Keep enable and tag mode in flops, since every parser and mapper reads them each clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iface_enable   <= '0;
      iface_tag_mode <= '0;
    end else if (shadow_write) begin
      iface_enable[table_iface][table_port][table_bank]   <= table_entry.enable;
      iface_tag_mode[table_iface][table_port][table_bank] <= table_entry.tag_mode;
    end
  end

  // Keep offset and budgets in a shadow RAM for reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_write <= 1'b0;
    end else begin
      shadow_write <= start_write && write_table_word;
    end
  end

  assign shadow_wr_data = '{
          offset: table_entry.offset,
          budget_bytes: table_entry.budget_bytes,
          budget_cells: table_entry.budget_cells
      };
  assign shadow_read = start_read && (read_region == REGION_IFACE);
  assign shadow_rd_addr = {ar_addr[12], ar_addr[10:5], ar_addr[4:3]};

  always_ff @(posedge clk) begin
    if (shadow_read) begin
      shadow_rd_addr_q <= shadow_rd_addr;
    end
  end

  gt_ram_1r1w #(
      .DEPTH(NUM_SHADOW),
      .WIDTH($bits(shadow_entry_t))
  ) u_shadow (
      .clk(clk),
      .wr_en(shadow_write),
      .wr_addr({table_bank, table_iface, table_port}),
      .wr_data(shadow_wr_data),
      .rd_en(shadow_read),
      .rd_addr(shadow_rd_addr),
      .rd_data(shadow_rd_data)
  );

  // Collect interrupt events; an event wins over a clear on the same clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
    end else begin
      init_seen <= cfg.init_done;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[NUM_PORTS-1:0] = resync_event | swap_break;
    irq_set[IRQ_SWAP+:NUM_PORTS] = swap_event;
    irq_set[IRQ_ECC_CORRECTED] = counters.ecc_corrected;
    irq_set[IRQ_ECC_DATA] = counters.ecc_data;
    irq_set[IRQ_ECC_FATAL] = counters.ecc_fatal;
    irq_set[IRQ_INIT_DONE] = cfg.init_done && !init_seen;
  end

  assign irq_clear = (apply_write && (aw_addr == AXIL_ADDR_W'(REG_IRQ_STATUS)))
                   ? (w_data[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  // Collect error causes like interrupt events
  assign error_clear = (apply_write && (aw_addr == 20'h00200 + 20'(OCC_ERROR_STATUS)))
                     ? (w_data[ERROR_W-1:0] & strobe_mask[ERROR_W-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_status <= '0;
    end else begin
      error_status <= (error_status & ~error_clear) | counters.error_event;
    end
  end

  // Register the interrupt output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & ~irq_mask) || |(error_status & ~error_mask);
    end
  end


  // Drive the settings
  assign cfg.port_cfg       = port_cfg;
  assign cfg.global_cfg     = global_cfg;
  assign cfg.swap_arm       = swap_arm;
  assign cfg.swap_bcount    = swap_bcount;
  assign cfg.iface_enable   = iface_enable;
  assign cfg.iface_tag_mode = iface_tag_mode;
  assign cfg.inject_valid   = inject_valid;
  assign cfg.inject_mem     = inject_mem;
  assign cfg.inject_double  = inject_double;

endmodule
