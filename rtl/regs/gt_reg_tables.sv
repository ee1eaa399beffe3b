// Interface and flow table accesses of the register block

module gt_reg_tables
  import gt_pkg::*;
  import gt_regs_pkg::*;
#(
    localparam int ADDR_HIGH = 17,
    localparam int DATA_HIGH = 29
) (
    input logic clk,
    input logic rst_n,

    // Accesses started by the register block
    input logic               start_write,
    input logic               start_read,
    input logic               write_table_stage,
    input logic               write_table_word,
    input logic               write_flow_stage,
    input logic               write_flow_access,
    input logic               write_binding,
    input logic               read_flow_access,
    input logic               read_binding,
    input logic               shadow_read,
    // Only the address bits that the tables use are passed in, and flow table addresses
    // leave bits 15:14 to the region decode
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ADDR_HIGH:2] aw_addr,
    input logic [ADDR_HIGH:2] ar_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DATA_HIGH:0] w_data,

    // Tables in the units
    gt_table_if.regs iface_table[NUM_PIPES],
    gt_table_if.regs flow_table [NUM_PIPES],

    // Results
    output logic                                            table_busy,
    output logic [    NUM_IFS-1:0][NUM_PORTS-1:0][1:0]      iface_enable,
    output logic [    NUM_IFS-1:0][NUM_PORTS-1:0][1:0][2:0] iface_tag_mode,
    output logic [AXIL_DATA_W-1:0]                          shadow_word,
    output logic                                            flow_ack,
    output logic [AXIL_DATA_W-1:0]                          flow_word
);

  // Flow table request and answers
  logic                                               flow_req;
  logic          [     NUM_PIPES-1:0]                 flow_acks;

  // Interface table writes
  logic                                               staged_enable;
  logic          [               2:0]                 staged_tag_mode;
  logic          [       CYCLE_W-1:0]                 staged_offset;
  logic          [BUDGET_CELLS_W-1:0]                 staged_cells;
  iface_entry_t                                       table_entry;
  logic                                               table_bank;
  logic          [          IF_W-1:0]                 table_iface;
  logic          [        PORT_W-1:0]                 table_port;
  logic          [     NUM_PIPES-1:0]                 table_pending;
  logic          [     NUM_PIPES-1:0]                 table_ack;
  logic                                               shadow_write;
  shadow_entry_t                                      shadow_wr_data;
  shadow_entry_t                                      shadow_rd_data;
  logic          [  ENTRY_ADDR_W-1:0]                 shadow_rd_addr;
  logic          [  ENTRY_ADDR_W-1:0]                 shadow_rd_addr_q;

  // Flow table accesses
  logic          [BUDGET_CELLS_W-1:0]                 staged_contract_cells;
  logic                                               flow_write;
  table_e                                             flow_sel;
  logic                                               flow_bank;
  logic          [    FLOW_IDX_W-1:0]                 flow_index;
  logic          [        PIPE_W-1:0]                 flow_pipe;
  logic          [              63:0]                 flow_wdata;
  logic                                               flow_high;
  logic          [     NUM_PIPES-1:0][CONTRACT_W-1:0] flow_rdatas;
  logic          [    CONTRACT_W-1:0]                 flow_rdata;

  // Stage word 0 of an interface entry, write the entry on word 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_enable   <= 1'b0;
      staged_tag_mode <= '0;
      staged_offset   <= '0;
      staged_cells    <= '0;
    end else if (start_write && write_table_stage) begin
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

  assign table_busy = (table_pending & ~table_ack) != '0;

  // Format an interface entry word as read
  always_comb begin
    shadow_word = '0;
    if (ar_addr[2]) begin
      shadow_word = AXIL_DATA_W'(shadow_rd_data.budget_bytes);
    end else begin
      shadow_word[0] = iface_enable[shadow_rd_addr_q[IF_W+PORT_W-1:PORT_W]]
                                   [shadow_rd_addr_q[PORT_W-1:0]][shadow_rd_addr_q[ENTRY_ADDR_W-1]];
      shadow_word[6:4] = iface_tag_mode[shadow_rd_addr_q[IF_W+PORT_W-1:PORT_W]]
                                       [shadow_rd_addr_q[PORT_W-1:0]][shadow_rd_addr_q[ENTRY_ADDR_W-1]];
      shadow_word[10:8] = shadow_rd_data.offset;
      shadow_word[29:16] = shadow_rd_data.budget_cells;
    end
  end

  // Format a flow table word as read
  always_comb begin
    flow_word = '0;
    if (flow_sel == TBL_FLOW_PORT) begin
      flow_word[PORT_W-1:0] = flow_rdata[PORT_W-1:0];
    end else if (flow_high) begin
      flow_word[BUDGET_BYTES_W-1:0] = flow_rdata[CONTRACT_BYTES_LSB+:BUDGET_BYTES_W];
    end else begin
      flow_word[BUDGET_CELLS_W-1:0] = flow_rdata[CONTRACT_CELLS_LSB+:BUDGET_CELLS_W];
    end
  end

endmodule
