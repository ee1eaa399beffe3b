// Register map of the register block

package gt_regs_pkg;
  import gt_pkg::*;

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
  // 8 per flow, bindings at 0x4000 + 4 per flow, over-contract counters at 0x8000 + 8 per flow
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

  // Find the region of an address
  // Each branch sets the result, because Verilator does not count a return taken in a
  // branch as coverage of that branch.
  function automatic region_e region_of(input logic [AXIL_ADDR_W-1:7] address);
    region_e region;
    if (address[19:8] == 12'h000) begin
      region = REGION_PLAIN;
    end else if (address[19:7] == 13'h0002) begin
      region = REGION_PLAIN;
    end else if (address[19:8] == 12'h002) begin
      region = REGION_PLAIN;
    end else if (address[19:13] == 7'h08) begin
      region = REGION_PLAIN;
    end else if ((address[19:13] == 7'h10) && !address[11]) begin
      region = REGION_IFACE;
    end else if (PE_EN && (address[19:18] == 2'b01)) begin
      region = REGION_FLOW;
    end else if (address[19]) begin
      region = REGION_COUNTER;
    end else begin
      region = REGION_NONE;
    end
    return region;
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

  function automatic logic flow_counter_of(input logic [2:0] page,
                                           input logic [FLOW_FIELD_W-1:0] flow);
    return (page == 3'b100) && ((FLOW_FIELD_W + 1)'(flow) < FLOW_LIMIT);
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

endpackage
