// Register block

module gt_register_block
  import gt_pkg::*;
  import gt_regs_pkg::*;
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

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_APPLY,
    ST_TABLE,
    ST_SHADOW,
    ST_FLOW,
    ST_COUNTER
  } state_e;

  // Responses, shown only out of reset
  logic                                                   bvalid_q;
  logic                                                   rvalid_q;

  // Held AXI4-Lite requests
  logic                                                   aw_held;
  logic        [AXIL_ADDR_W-1:0]                          aw_addr;
  logic                                                   w_held;
  logic        [AXIL_DATA_W-1:0]                          w_data;
  logic        [AXIL_STRB_W-1:0]                          w_strb;
  logic                                                   ar_held;
  logic        [AXIL_ADDR_W-1:0]                          ar_addr;

  // Access engine
  state_e                                                 state;
  logic                                                   serving_write;
  logic                                                   write_ready;
  logic                                                   read_ready;
  logic                                                   start_write;
  logic                                                   start_read;
  region_e                                                write_region;
  region_e                                                read_region;
  logic                                                   write_table_word;
  logic                                                   write_contract;
  logic                                                   write_binding;
  logic                                                   read_contract;
  logic                                                   read_binding;
  logic                                                   write_flow_access;
  logic                                                   write_flow_stage;
  logic                                                   read_flow_access;
  logic                                                   write_flow_counter;
  logic                                                   read_flow_counter;
  plain_read_t                                            write_old;
  plain_read_t                                            read_plain;
  status_t                                                status;
  logic        [AXIL_DATA_W-1:0]                          write_merged;
  logic        [AXIL_DATA_W-1:0]                          strobe_mask;
  logic                                                   plain_write;
  logic                                                   apply_write;
  logic        [AXIL_DATA_W-1:0]                          apply_data;
  logic        [AXIL_DATA_W-1:0]                          high_latch;

  // Settings
  port_cfg_t   [  NUM_PORTS-1:0][          1:0]           port_cfg;
  global_cfg_t                                            global_cfg;
  logic        [  NUM_PORTS-1:0]                          swap_arm;
  logic        [  NUM_PORTS-1:0][ BCOUNT_W-1:0]           swap_bcount;
  logic        [    NUM_IFS-1:0][NUM_PORTS-1:0][1:0]      iface_enable;
  logic        [    NUM_IFS-1:0][NUM_PORTS-1:0][1:0][2:0] iface_tag_mode;
  logic                                                   inject_valid;
  mem_sel_e                                               inject_mem;
  logic                                                   inject_double;

  // Table accesses
  logic                                                   write_table_stage;
  logic                                                   shadow_read;
  logic                                                   table_busy;
  logic        [AXIL_DATA_W-1:0]                          shadow_word;
  logic                                                   flow_ack;
  logic        [AXIL_DATA_W-1:0]                          flow_word;

  // Interrupts, error causes and occupancy
  logic        [      IRQ_W-1:0]                          irq_status;
  logic        [      IRQ_W-1:0]                          irq_mask;
  logic        [    ERROR_W-1:0]                          error_status;
  logic        [    ERROR_W-1:0]                          error_mask;
  logic        [   HEALTH_W-1:0]                          health_q;
  occupancy_t                                             occupancy_q;
  logic                                                   error_test;

  // Take address and data into holding registers, and keep every handshake low in reset.
  // The valids are gated too, because on the first clock of reset their flops still hold
  // the old values.
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready  = rst_n && !w_held;
  assign s_axil_arready = rst_n && !ar_held;
  assign s_axil_bvalid  = rst_n && bvalid_q;
  assign s_axil_rvalid  = rst_n && rvalid_q;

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
  assign write_flow_counter = (write_region == REGION_FLOW) && flow_counter_of(
      aw_addr[15:13], aw_addr[12:3]
  );
  assign read_flow_counter = (read_region == REGION_FLOW) && flow_counter_of(
      ar_addr[15:13], ar_addr[12:3]
  );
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

  // Apply every write of the plain region, since the field decode ignores addresses not listed
  assign write_merged = (write_old.data & ~strobe_mask) | (w_data & strobe_mask);
  assign plain_write  = start_write && (write_region == REGION_PLAIN);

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
      bvalid_q      <= 1'b0;
      rvalid_q      <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
      case (state)
        ST_IDLE: begin
          if (start_write) begin
            serving_write <= 1'b1;
            if ((write_region == REGION_IFACE) && aw_addr[2]) begin
              state <= ST_TABLE;
            end else if (write_flow_access) begin
              state <= ST_FLOW;
            end else if ((write_region == REGION_COUNTER) || write_flow_counter) begin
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
            end else if ((read_region == REGION_COUNTER) || read_flow_counter) begin
              state <= ST_COUNTER;
            end else begin
              rvalid_q <= 1'b1;
            end
          end
        end
        ST_APPLY: begin
          state    <= ST_IDLE;
          bvalid_q <= 1'b1;
        end
        ST_TABLE: begin
          if (!table_busy) begin
            state    <= ST_IDLE;
            bvalid_q <= 1'b1;
          end
        end
        ST_SHADOW: begin
          state    <= ST_IDLE;
          rvalid_q <= 1'b1;
        end
        ST_FLOW: begin
          if (flow_ack) begin
            state <= ST_IDLE;
            if (serving_write) begin
              bvalid_q <= 1'b1;
            end else begin
              rvalid_q <= 1'b1;
            end
          end
        end
        ST_COUNTER: begin
          if (counters.ack) begin
            state <= ST_IDLE;
            if (serving_write) begin
              bvalid_q <= 1'b1;
            end else begin
              rvalid_q <= 1'b1;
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
        s_axil_bresp <= (write_flow_access || write_flow_stage || write_flow_counter) ? RESP_OKAY
                                                                                      : RESP_SLVERR;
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
      s_axil_rdata <= shadow_word;
    end else if ((state == ST_FLOW) && flow_ack && !serving_write) begin
      s_axil_rdata <= flow_word;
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
    end else if (start_write && ((write_region == REGION_COUNTER) || write_flow_counter)) begin
      counters.req <= 1'b1;
    end else if (start_read && ((read_region == REGION_COUNTER) || read_flow_counter)) begin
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
      inject_mem  <= MEM_DATA;
      inject_double <= 1'b0;
    end else if (apply_write) begin
      if (aw_addr[19:8] == 12'h000) begin
        case (aw_addr[7:0])
          REG_PORT_ENABLE: global_cfg.port_enable <= apply_data[NUM_PORTS-1:0];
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
      end else if (aw_addr[19:7] == 13'h0002) begin
        case (aw_addr[4:2])
          SWAP_CTRL: swap_arm[aw_addr[6:5]] <= apply_data[0];
          SWAP_TARGET: swap_bcount[aw_addr[6:5]] <= w_data;
          default: ;
        endcase
      end else if (aw_addr[19:13] == 7'h08) begin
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

  // Interface and flow tables
  assign write_table_stage = start_write && (write_region == REGION_IFACE) && !aw_addr[2];
  assign shadow_read = start_read && (read_region == REGION_IFACE);

  gt_reg_tables u_tables (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_write      (start_write),
      .start_read       (start_read),
      .write_table_stage(write_table_stage),
      .write_table_word (write_table_word),
      .write_flow_stage (write_flow_stage),
      .write_flow_access(write_flow_access),
      .write_binding    (write_binding),
      .read_flow_access (read_flow_access),
      .read_binding     (read_binding),
      .shadow_read      (shadow_read),
      .aw_addr          (aw_addr[17:2]),
      .ar_addr          (ar_addr[17:2]),
      .w_data           (w_data[29:0]),
      .iface_table      (iface_table),
      .flow_table       (flow_table),
      .table_busy       (table_busy),
      .iface_enable     (iface_enable),
      .iface_tag_mode   (iface_tag_mode),
      .shadow_word      (shadow_word),
      .flow_ack         (flow_ack),
      .flow_word        (flow_word)
  );

  // Interrupts, error causes and occupancy
  gt_reg_interrupts u_interrupts (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (cfg.init_done),
      .swap_event   (swap_event),
      .swap_break   (swap_break),
      .resync_event (resync_event),
      .ecc_corrected(counters.ecc_corrected),
      .ecc_data     (counters.ecc_data),
      .ecc_fatal    (counters.ecc_fatal),
      .error_event  (counters.error_event),
      .health       (counters.health),
      .apply_write  (apply_write),
      .aw_addr      (aw_addr),
      .apply_data   (apply_data[IRQ_W-1:0]),
      .w_data       (w_data[IRQ_W-1:0]),
      .strobe_mask  (strobe_mask[IRQ_W-1:0]),
      .occupancy    (occupancy),
      .irq_status   (irq_status),
      .irq_mask     (irq_mask),
      .error_status (error_status),
      .error_mask   (error_mask),
      .health_q     (health_q),
      .occupancy_q  (occupancy_q),
      .irq          (irq)
  );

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
