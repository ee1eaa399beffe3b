// Register and interrupt testbench

`timescale 1ps / 1ps

module tb_regs;
  import gt_pkg::*;

  localparam int CLOCK_PS = 2500;
  localparam longint START_NS = 64'd1_000_000_000;
  localparam int ACCESS_TIMEOUT = 20000;

  // Register map
  localparam bit [19:0] A_ID = 20'h00000;
  localparam bit [19:0] A_BUILD = 20'h00004;
  localparam bit [19:0] A_INIT_STATUS = 20'h00008;
  localparam bit [19:0] A_PORT_ENABLE = 20'h0000C;
  localparam bit [19:0] A_IRQ_STATUS = 20'h00010;
  localparam bit [19:0] A_IRQ_MASK = 20'h00014;
  localparam bit [19:0] A_INJECT = 20'h00018;
  localparam bit [19:0] A_SHARED_CELLS = 20'h0001C;
  localparam bit [19:0] A_RESERVE_CELLS = 20'h00020;
  localparam bit [19:0] A_ALPHA = 20'h00030;
  localparam bit [19:0] A_IFACE_PIPE = 20'h00040;
  localparam bit [19:0] A_SWAP = 20'h00100;
  localparam bit [19:0] A_PORT_SETTINGS = 20'h10000;
  localparam bit [19:0] A_IFACE_TABLE = 20'h20000;
  localparam bit [19:0] A_CNT_DROP = 20'h80000;
  localparam bit [19:0] A_CNT_SENT = 20'h80400;
  localparam bit [19:0] A_CNT_RESYNC = 20'h80500;
  localparam bit [19:0] A_CNT_DEMOTED = 20'h80520;
  localparam bit [19:0] A_CNT_ECC_CORRECTED = 20'h80540;
  localparam bit [19:0] A_CNT_ECC_DATA = 20'h80548;
  localparam bit [19:0] A_CNT_ECC_FATAL = 20'h80550;
  localparam bit [19:0] A_CNT_PEAK = 20'h80600;
  localparam bit [19:0] A_CNT_IFACE = 20'h90000;
  localparam bit [19:0] A_CNT_FLOW = 20'h48000;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // Interrupt status bits
  localparam int IRQ_ECC_CORRECTED = 8;
  localparam int IRQ_ECC_DATA = 9;
  localparam int IRQ_ECC_FATAL = 10;
  localparam int IRQ_INIT_DONE = 11;
  localparam bit [31:0] IRQ_ALL = 32'h0000_0FFF;

  // Access latencies of the interface page, in clocks
  localparam int LAT_REG_READ = 2;
  localparam int LAT_REG_WRITE = 3;
  localparam int LAT_TABLE_READ = 3;
  localparam int LAT_TABLE_WRITE = 4;
  localparam int LAT_COUNTER = 5;
  localparam int LAT_IFACE_COUNTER = 7;
  localparam int LAT_FLOW_COUNTER = 6;

  // A read whose address is taken this many clocks after a drop's last beat sees the drop
  localparam int FLOW_COUNT_CLOCKS = 11;

  // Kinds of address in the map
  typedef enum int {
    K_RW,
    K_RO,
    K_W1C,
    K_COUNTER,
    K_TABLE0,
    K_TABLE1,
    K_RESERVED
  } kind_e;

  typedef struct {
    bit [19:0] addr;
    kind_e     kind;
    bit [31:0] reset_value;
    bit [31:0] known_mask;
    bit [31:0] write_mask;
    int        latency;
    string     name;
  } reg_t;

  // Clock, reset and time
  logic clk;
  logic rst_n;
  longint clock;
  logic [63:0] ptp_ns;
  logic [15:0] ptp_frac;
  logic ptp_step;
  longint pending_step_ns;

  initial begin
    clk = 0;
    forever #(CLOCK_PS / 2) clk = ~clk;
  end

  always @(posedge clk) clock <= clock + 1;

  always @(negedge clk) begin
    if (pending_step_ns != 0) begin
      ptp_ns <= ptp_ns + 64'(pending_step_ns);
      ptp_step <= 1'b1;
      pending_step_ns = 0;
    end else begin
      {ptp_ns, ptp_frac} <= {ptp_ns, ptp_frac} + {64'd2, 16'h8000};
      ptp_step <= 1'b0;
    end
  end

  // Streams
  logic s_tvalid[4];
  logic s_tready[4];
  logic [511:0] s_tdata[4];
  logic [63:0] s_tkeep[4];
  logic s_tlast[4];
  logic [21:0] s_tuser[4];
  logic m_tvalid[4];
  logic m_tready[4];
  logic [511:0] m_tdata[4];
  logic [63:0] m_tkeep[4];
  logic m_tlast[4];
  logic [0:0] m_tuser[4];

  // Control
  logic axil_awvalid;
  logic axil_awready;
  logic [19:0] axil_awaddr;
  logic axil_wvalid;
  logic axil_wready;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_bvalid;
  logic axil_bready;
  logic [1:0] axil_bresp;
  logic axil_arvalid;
  logic axil_arready;
  logic [19:0] axil_araddr;
  logic axil_rvalid;
  logic axil_rready;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic irq;

  // Device under test
`define GT_REGS_PIPE(i) \
      .s``i``_tvalid(s_tvalid[i]), \
      .s``i``_tready(s_tready[i]), \
      .s``i``_tdata(s_tdata[i]), \
      .s``i``_tkeep(s_tkeep[i]), \
      .s``i``_tlast(s_tlast[i]), \
      .s``i``_tuser(s_tuser[i]),
`define GT_REGS_PORT(p) \
      .m``p``_tvalid(m_tvalid[p]), \
      .m``p``_tready(m_tready[p]), \
      .m``p``_tdata(m_tdata[p]), \
      .m``p``_tkeep(m_tkeep[p]), \
      .m``p``_tlast(m_tlast[p]), \
      .m``p``_tuser(m_tuser[p]),

  gt_tcqf_top dut (
      .clk(clk),
      .rst_n(rst_n),
      `GT_REGS_PIPE(0)
      `GT_REGS_PIPE(1)
      `GT_REGS_PIPE(2)
      `GT_REGS_PIPE(3)
      `GT_REGS_PORT(0)
      `GT_REGS_PORT(1)
      `GT_REGS_PORT(2)
      `GT_REGS_PORT(3)
      .ptp_ns(ptp_ns),
      .ptp_frac(ptp_frac),
      .ptp_step(ptp_step),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr(axil_awaddr),
      .s_axil_wvalid(axil_wvalid),
      .s_axil_wready(axil_wready),
      .s_axil_wdata(axil_wdata),
      .s_axil_wstrb(axil_wstrb),
      .s_axil_bvalid(axil_bvalid),
      .s_axil_bready(axil_bready),
      .s_axil_bresp(axil_bresp),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_araddr(axil_araddr),
      .s_axil_rvalid(axil_rvalid),
      .s_axil_rready(axil_rready),
      .s_axil_rdata(axil_rdata),
      .s_axil_rresp(axil_rresp),
      .irq(irq)
  );

`undef GT_REGS_PIPE
`undef GT_REGS_PORT

  // Checks
  int checks;
  int errors;
  string test_name;
  longint max_clocks;
  longint last_progress;

  function automatic void check(bit ok, string message);
    if (ok) checks++;
    else begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // Watchdog: a bound on the whole test and on clocks without a completed access or beat
  always @(posedge clk) begin
    if (clock > max_clocks) begin
      $display("TEST FAILED watchdog: %0d clocks", clock);
      $fatal(1, "watchdog: test ran past %0d clocks", max_clocks);
    end
    if (clock - last_progress > 100000) begin
      $display("TEST FAILED watchdog: no progress for 100000 clocks");
      $fatal(1, "watchdog: no progress since clock %0d", last_progress);
    end
    if ((axil_bvalid && axil_bready) || (axil_rvalid && axil_rready)) last_progress <= clock;
  end

  // Frames
  class tb_frame;
    byte unsigned data[];
    bit [21:0] tuser;
    int port;
    bit bad_keep;
  endclass

  tb_frame pipe_queue[4][$];
  int pause_percent;
  bit beat_taken[4];
  tb_frame current[4];
  int beat_index[4];
  bit drive_enable;
  int frames_in[4];
  int frames_in_to_port[4];
  longint bytes_in_to_port[4];
  longint in_reset_transfers;

  // Captured egress frames
  tb_frame egress_frames[4][$];
  byte unsigned egress_bytes[4][$];
  int egress_count[4];
  int egress_aborts[4];
  longint egress_bytes_total[4];

  function automatic tb_frame make_frame(int length, int port, int iface, int cls, int flow, int mark);
    tb_frame frame = new();
    frame.data = new[length];
    foreach (frame.data[i]) frame.data[i] = 8'($urandom);
    frame.data[0] = 8'h02;
    frame.data[1] = 8'h00;
    frame.data[2] = 8'h00;
    frame.data[3] = 8'h00;
    frame.data[4] = 8'h00;
    frame.data[5] = 8'h01;
    frame.data[6] = 8'h02;
    frame.data[7] = 8'h00;
    {frame.data[8], frame.data[9], frame.data[10], frame.data[11]} = 32'(mark);
    frame.data[12] = 8'h88;
    frame.data[13] = 8'hB5;
    frame.tuser = {4'(cls), 10'(flow), 6'(iface), 2'(port)};
    frame.port = port;
    return frame;
  endfunction

  // One MPLS label at depth 0 carrying the cycle in its TC
  function automatic tb_frame make_mpls(int length, int port, int iface, int cycle, int mark);
    tb_frame frame = make_frame(length, port, iface, 8, 0, mark);
    frame.data[12] = 8'h88;
    frame.data[13] = 8'h47;
    frame.data[14] = 8'h00;
    frame.data[15] = 8'h10;
    frame.data[16] = 8'((cycle << 1) | 1);
    frame.data[17] = 8'd64;
    return frame;
  endfunction

  function automatic void offer(int pipe, tb_frame frame);
    pipe_queue[pipe].push_back(frame);
  endfunction

  function automatic bit pipes_busy();
    for (int i = 0; i < 4; i++) if (current[i] != null || pipe_queue[i].size() != 0) return 1;
    return 0;
  endfunction

  // Take accepted beats
  always @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      beat_taken[i] = s_tvalid[i] && s_tready[i];
      if (s_tvalid[i] && s_tready[i]) begin
        if (!rst_n) in_reset_transfers++;
        else if (current[i] != null) begin
          last_progress <= clock;
          beat_index[i]++;
          if (beat_index[i] * 64 >= current[i].data.size()) begin
            frames_in[i]++;
            frames_in_to_port[current[i].port]++;
            bytes_in_to_port[current[i].port] += current[i].data.size();
            current[i] = null;
          end
        end
      end
    end
  end

  // Present beats, pausing inside a frame only after a beat was taken
  always @(negedge clk) begin
    for (int i = 0; i < 4; i++) begin
      bit pause;
      if (!drive_enable) current[i] = null;
      if (current[i] == null && drive_enable && pipe_queue[i].size() != 0) begin
        current[i] = pipe_queue[i].pop_front();
        beat_index[i] = 0;
      end
      pause = current[i] != null && beat_index[i] > 0 && beat_taken[i] && $urandom_range(0, 99) < pause_percent;
      if (current[i] == null || pause) begin
        s_tvalid[i] = 0;
        s_tlast[i] = 0;
        s_tkeep[i] = '0;
      end else begin
        automatic int base = beat_index[i] * 64;
        automatic int size = current[i].data.size();
        s_tvalid[i] = 1;
        s_tuser[i] = current[i].tuser;
        s_tlast[i] = base + 64 >= size;
        for (int k = 0; k < 64; k++) begin
          s_tdata[i][8*k+:8] = base + k < size ? current[i].data[base+k] : 8'h00;
          s_tkeep[i][k] = base + k < size;
        end
        // A hole in the first beat breaks the stream rules
        if (current[i].bad_keep && beat_index[i] == 0) s_tkeep[i][63] = 1'b0;
      end
    end
  end

  // MAC models: always ready, collect frames
  longint last_egress_clock;
  always @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      if (rst_n && m_tvalid[p] && m_tready[p]) begin
        last_progress <= clock;
        for (int k = 0; k < 64; k++) if (m_tkeep[p][k]) egress_bytes[p].push_back(m_tdata[p][8*k+:8]);
        if (m_tlast[p]) begin
          automatic tb_frame frame = new();
          last_egress_clock <= clock;
          frame.data = new[egress_bytes[p].size()];
          foreach (frame.data[k]) frame.data[k] = egress_bytes[p][k];
          frame.tuser = 22'(m_tuser[p]);
          frame.port = p;
          egress_bytes[p].delete();
          egress_frames[p].push_back(frame);
          if (m_tuser[p][0]) egress_aborts[p]++;
          else begin
            egress_count[p]++;
            egress_bytes_total[p] += frame.data.size();
          end
        end
      end
      if (!rst_n) egress_bytes[p].delete();
    end
  end

  // Bus levels in reset: every ready and valid low, from the first clock of reset
  int reset_clock;
  int reset_violations_first;
  int reset_violations_later;
  bit check_reset_levels;
  int high_clocks[string];
  int high_first[string];

  function automatic void note_high(string name, logic level);
    if (level !== 1'b0) begin
      if (!high_clocks.exists(name)) begin
        high_clocks[name] = 0;
        high_first[name] = reset_clock;
      end
      high_clocks[name]++;
      if (reset_clock == 1) reset_violations_first++;
      else reset_violations_later++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_clock++;
      if (check_reset_levels) begin
        for (int i = 0; i < 4; i++) begin
          note_high($sformatf("s%0d_tready", i), s_tready[i]);
          note_high($sformatf("m%0d_tvalid", i), m_tvalid[i]);
        end
        note_high("s_axil_awready", axil_awready);
        note_high("s_axil_wready", axil_wready);
        note_high("s_axil_arready", axil_arready);
        note_high("s_axil_bvalid", axil_bvalid);
        note_high("s_axil_rvalid", axil_rvalid);
      end
    end else begin
      // Report each signal once per reset
      if (reset_clock != 0 && check_reset_levels) begin
        check(high_clocks.size() == 0, $sformatf("reset of %0d clocks at clock %0d: %0d signals high", reset_clock,
                                                 clock, high_clocks.size()));
        foreach (high_clocks[name])
          $error("  %s high on %0d clocks of that reset, first on clock %0d of it", name, high_clocks[name],
                 high_first[name]);
      end
      high_clocks.delete();
      high_first.delete();
      reset_clock = 0;
    end
  end

  // First clocks after reset with any ingress tready and with irq high
  longint tready_first;
  longint irq_first;
  always @(posedge clk) begin
    if (!rst_n) begin
      tready_first <= -1;
      irq_first <= -1;
    end else begin
      if ((s_tready[0] || s_tready[1] || s_tready[2] || s_tready[3]) && tready_first < 0) tready_first <= clock;
      if (irq && irq_first < 0) irq_first <= clock;
    end
  end

  // AXI4-Lite master
  longint last_b_clock;
  longint last_r_clock;
  longint last_aw_clock;
  longint last_ar_clock;

  task automatic axil_idle();
    axil_awvalid = 0;
    axil_awaddr = '0;
    axil_wvalid = 0;
    axil_wdata = '0;
    axil_wstrb = '0;
    axil_bready = 0;
    axil_arvalid = 0;
    axil_araddr = '0;
    axil_rready = 0;
  endtask

  // Write, starting at the next falling edge unless now is set
  task automatic axil_write_full(input bit [19:0] addr, input bit [31:0] data, input bit [3:0] strb, input bit now,
                                 output bit [1:0] resp, output int latency);
    longint t_aw = -1;
    longint t_w = -1;
    longint t_b = -1;
    longint start;
    if (!now) @(negedge clk);
    start = clock;
    axil_awvalid = 1;
    axil_awaddr = addr;
    axil_wvalid = 1;
    axil_wdata = data;
    axil_wstrb = strb;
    axil_bready = 1;
    forever begin
      bit aw_now;
      bit w_now;
      @(posedge clk);
      aw_now = axil_awvalid && axil_awready;
      w_now = axil_wvalid && axil_wready;
      if (aw_now) t_aw = clock;
      if (w_now) t_w = clock;
      if (axil_bvalid && axil_bready && t_aw >= 0 && t_w >= 0) begin
        t_b = clock;
        resp = axil_bresp;
      end
      @(negedge clk);
      if (aw_now) axil_awvalid = 0;
      if (w_now) axil_wvalid = 0;
      if (t_b >= 0) begin
        axil_bready = 0;
        break;
      end
      if (clock - start > ACCESS_TIMEOUT) begin
        $display("TEST FAILED write to 0x%05h got no response", addr);
        $fatal(1, "write to 0x%05h got no response in %0d clocks", addr, ACCESS_TIMEOUT);
      end
    end
    last_aw_clock = t_aw > t_w ? t_aw : t_w;
    last_b_clock = t_b;
    latency = int'(t_b - last_aw_clock);
  endtask

  task automatic axil_read_full(input bit [19:0] addr, input bit now, output bit [31:0] data, output bit [1:0] resp,
                                output int latency);
    longint t_ar = -1;
    longint t_r = -1;
    longint start;
    if (!now) @(negedge clk);
    start = clock;
    axil_arvalid = 1;
    axil_araddr = addr;
    axil_rready = 1;
    forever begin
      bit ar_now;
      @(posedge clk);
      ar_now = axil_arvalid && axil_arready;
      if (ar_now) t_ar = clock;
      if (axil_rvalid && axil_rready && t_ar >= 0) begin
        t_r = clock;
        data = axil_rdata;
        resp = axil_rresp;
      end
      @(negedge clk);
      if (ar_now) axil_arvalid = 0;
      if (t_r >= 0) begin
        axil_rready = 0;
        break;
      end
      if (clock - start > ACCESS_TIMEOUT) begin
        $display("TEST FAILED read of 0x%05h got no response", addr);
        $fatal(1, "read of 0x%05h got no response in %0d clocks", addr, ACCESS_TIMEOUT);
      end
    end
    last_ar_clock = t_ar;
    last_r_clock = t_r;
    latency = int'(t_r - t_ar);
  endtask

  task automatic write_ok(input bit [19:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    int latency;
    axil_write_full(addr, data, 4'hF, 0, resp, latency);
    check(resp == OKAY, $sformatf("write 0x%08h to 0x%05h answered %0d", data, addr, resp));
  endtask

  task automatic read_ok(input bit [19:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    int latency;
    axil_read_full(addr, 0, data, resp, latency);
    check(resp == OKAY, $sformatf("read of 0x%05h answered %0d", addr, resp));
  endtask

  // Read a 64-bit counter, low word first
  task automatic read64(input bit [19:0] addr, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    read_ok(addr, low);
    read_ok(addr + 4, high);
    value = {high, low};
  endtask

  task automatic expect_reg(input bit [19:0] addr, input bit [31:0] mask, input bit [31:0] want, input string what);
    bit [31:0] value;
    read_ok(addr, value);
    check((value & mask) == (want & mask), $sformatf("%s (0x%05h) reads 0x%08h, expected 0x%08h under mask 0x%08h",
                                                     what, addr, value, want, mask));
  endtask

  task automatic expect_counter(input bit [19:0] addr, input longint want, input string what);
    longint value;
    read64(addr, value);
    check(value == want, $sformatf("%s (0x%05h) is %0d, expected %0d", what, addr, value, want));
  endtask

  // Reset, holding the buses quiet
  task automatic reset_dut(int clocks);
    rst_n = 0;
    drive_enable = 0;
    axil_idle();
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic wait_clocks(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic wait_init();
    bit [31:0] value;
    int polls = 0;
    do begin
      read_ok(A_INIT_STATUS, value);
      polls++;
    end while (!value[0] && polls < 5000);
    check(value[0], "initialization did not finish");
  endtask

  // Address map
  function automatic bit [19:0] port_reg(int port, int bank, int offset);
    return A_PORT_SETTINGS + 20'(32'h800 * port + 32'h400 * bank + offset);
  endfunction

  function automatic bit [19:0] iface_entry(int bank, int iface, int port);
    return A_IFACE_TABLE + 20'(32'h1000 * bank + 32'h20 * iface + 32'h8 * port);
  endfunction

  function automatic bit [31:0] build_value();
    bit layout = 0;
`ifdef GT_LAYOUT_BUILD
    layout = 1;
`endif
    return {16'(FLOWS_PER_PIPE), 13'd0, layout, IP_EN, PE_EN};
  endfunction

  reg_t regs[$];

  function automatic void add(bit [19:0] addr, kind_e kind, bit [31:0] reset_value, bit [31:0] known_mask,
                              bit [31:0] write_mask, int latency, string name);
    reg_t r;
    r.addr = addr;
    r.kind = kind;
    r.reset_value = reset_value;
    r.known_mask = known_mask;
    r.write_mask = write_mask;
    r.latency = latency;
    r.name = name;
    regs.push_back(r);
  endfunction

  function automatic void add_counter(bit [19:0] addr, int latency, string name);
    add(addr, K_COUNTER, 0, '1, 0, latency, {name, " low"});
    add(addr + 4, K_COUNTER, 0, '1, 0, latency, {name, " high"});
  endfunction

  function automatic bit [19:0] flow_counter(int pipe, int flow);
    return A_CNT_FLOW + 20'(32'h10000 * pipe + 8 * flow);
  endfunction

  // Every listed address with its reset value, and a sample of unlisted ones
  function automatic void build_map();
    regs.delete();
    add(A_ID, K_RO, 32'h4754_4346, '1, 0, LAT_REG_READ, "ID");
    add(A_BUILD, K_RO, build_value(), '1, 0, LAT_REG_READ, "BUILD");
    add(A_INIT_STATUS, K_RO, 32'h1, '1, 0, LAT_REG_READ, "INIT_STATUS after initialization");
    add(A_PORT_ENABLE, K_RW, 0, '1, 32'hF, LAT_REG_READ, "PORT_ENABLE");
    add(A_IRQ_STATUS, K_W1C, 32'h800, '1, 0, LAT_REG_READ, "IRQ_STATUS after initialization");
    add(A_IRQ_MASK, K_RW, 32'hFFF, '1, 32'hFFF, LAT_REG_READ, "IRQ_MASK");
    add(A_INJECT, K_RW, 0, '1, 32'h1E, LAT_REG_READ, "INJECT");
    add(A_SHARED_CELLS, K_RW, 0, '1, 32'h7FFF, LAT_REG_READ, "SHARED_CELLS");
    for (int p = 0; p < 4; p++)
      add(A_RESERVE_CELLS + 20'(4 * p), K_RW, 0, '1, 32'h7FFF, LAT_REG_READ, $sformatf("RESERVE_CELLS[%0d]", p));
    add(A_ALPHA, K_RW, 0, '1, '1, LAT_REG_READ, "ALPHA");
    for (int k = 0; k < 4; k++)
      add(A_IFACE_PIPE + 20'(4 * k), K_RW, 0, '1, '1, LAT_REG_READ, $sformatf("IFACE_PIPE[%0d]", k));
    for (int a = 'h34; a < 'h40; a += 4) add(20'(a), K_RESERVED, 0, '1, 0, 0, "unlisted global");
    for (int a = 'h50; a < 'h100; a += 4) add(20'(a), K_RESERVED, 0, '1, 0, 0, "unlisted global");
    for (int p = 0; p < 4; p++) begin
      bit [19:0] base = A_SWAP + 20'(32'h20 * p);
      add(base, K_RW, 0, '1, 32'h1, LAT_REG_READ, $sformatf("SWAP_CTRL[%0d]", p));
      add(base + 4, K_RW, 0, '1, '1, LAT_REG_READ, $sformatf("SWAP_TARGET[%0d]", p));
      add(base + 8, K_RO, 0, '1, 0, LAT_REG_READ, $sformatf("PORT_STATUS[%0d]", p));
      add(base + 12, K_RO, 0, '1, 0, LAT_REG_READ, $sformatf("BCOUNT[%0d]", p));
      for (int a = 'h10; a < 'h20; a += 4) add(base + 20'(a), K_RESERVED, 0, '1, 0, 0, "unlisted swap");
    end
    for (int a = 'h180; a < 'h10000; a += 'h7C4) add(20'(a & 'hFFFFC), K_RESERVED, 0, '1, 0, 0, "unlisted");
    for (int p = 0; p < 4; p++) begin
      for (int b = 0; b < 2; b++) begin
        string where = $sformatf("port %0d bank %0d", p, b);
        add(port_reg(p, b, 'h000), K_RW, 0, '1, 32'h7FFF_000F, LAT_REG_READ, {where, " CYCLE"});
        add(port_reg(p, b, 'h004), K_RW, 0, '1, '1, LAT_REG_READ, {where, " PHASE_LO"});
        add(port_reg(p, b, 'h008), K_RW, 0, '1, '1, LAT_REG_READ, {where, " PHASE_HI"});
        add(port_reg(p, b, 'h00C), K_RW, 0, '1, 32'h0707_0707, LAT_REG_READ, {where, " WINDOW"});
        add(port_reg(p, b, 'h010), K_RW, 0, '1, '1, LAT_REG_READ, {where, " GUARD"});
        add(port_reg(p, b, 'h014), K_RW, 0, '1, 32'hFFFF, LAT_REG_READ, {where, " LEAD"});
        add(port_reg(p, b, 'h018), K_RW, 0, '1, 32'hFFFF_F0FF, LAT_REG_READ, {where, " WIRE"});
        add(port_reg(p, b, 'h01C), K_RW, 0, '1, 32'h003F_0771, LAT_REG_READ, {where, " BOUNDARY"});
        for (int c = 0; c < 8; c++)
          add(port_reg(p, b, 'h020 + 4 * c), K_RW, 0, '1, 32'hFFFF, LAT_REG_READ, $sformatf("%s QUANTUM[%0d]", where, c));
        for (int k = 0; k < 8; k++)
          add(port_reg(p, b, 'h040 + 4 * k), K_RW, 0, '1, 32'h3F, LAT_REG_READ, $sformatf("%s CYCLE_TO_DSCP[%0d]", where, k));
        for (int a = 'h060; a < 'h100; a += 'h24) add(port_reg(p, b, a & 'hFFC), K_RESERVED, 0, '1, 0, 0, "unlisted port");
        for (int d = 0; d < 64; d++)
          add(port_reg(p, b, 'h100 + 4 * d), K_RW, 0, '1, 32'hF, LAT_REG_READ, $sformatf("%s DSCP_TO_CYCLE[%0d]", where, d));
        for (int a = 'h200; a < 'h400; a += 'h7C) add(port_reg(p, b, a & 'hFFC), K_RESERVED, 0, '1, 0, 0, "unlisted port");
      end
    end
    for (int a = 'h12000; a < 'h20000; a += 'h1F04) add(20'(a & 'hFFFFC), K_RESERVED, 0, '1, 0, 0, "unlisted");
    for (int b = 0; b < 2; b++) begin
      for (int f = 0; f < 64; f++) begin
        for (int p = 0; p < 4; p++) begin
          string where = $sformatf("interface entry bank %0d interface %0d port %0d", b, f, p);
          add(iface_entry(b, f, p), K_TABLE0, 0, 32'h71, 32'h3FFF_0771, LAT_TABLE_READ, {where, " word 0"});
          add(iface_entry(b, f, p) + 4, K_TABLE1, 0, 32'h0, 32'h00FF_FFFF, LAT_TABLE_READ, {where, " word 1"});
        end
      end
    end
    for (int b = 0; b < 2; b++) begin
      add(A_IFACE_TABLE + 20'(32'h1000 * b + 32'h800), K_RESERVED, 0, '1, 0, 0, "unlisted interface table");
      add(A_IFACE_TABLE + 20'(32'h1000 * b + 32'hFFC), K_RESERVED, 0, '1, 0, 0, "unlisted interface table");
    end
    for (int a = 'h22000; a < 'h40000; a += 'h3C04) add(20'(a & 'hFFFFC), K_RESERVED, 0, '1, 0, 0, "unlisted");
    for (int p = 0; p < 4; p++) begin
      for (int r = 1; r < 22; r++)
        add_counter(A_CNT_DROP + 20'(32'h100 * p + 8 * r), LAT_COUNTER, $sformatf("drops port %0d reason %0d", p, r));
      add(A_CNT_DROP + 20'(32'h100 * p + 22 * 8), K_RESERVED, 0, '1, 0, 0, "unlisted drop reason");
      add(A_CNT_DROP + 20'(32'h100 * p + 'hFC), K_RESERVED, 0, '1, 0, 0, "unlisted drop reason");
      for (int k = 0; k < 3; k++) begin
        add_counter(A_CNT_SENT + 20'(32'h40 * p + 32'h10 * k), LAT_COUNTER, $sformatf("sent frames port %0d kind %0d", p, k));
        add_counter(A_CNT_SENT + 20'(32'h40 * p + 32'h10 * k + 8), LAT_COUNTER,
                    $sformatf("sent bytes port %0d kind %0d", p, k));
      end
      add(A_CNT_SENT + 20'(32'h40 * p + 32'h30), K_RESERVED, 0, '1, 0, 0, "unlisted sent kind");
      add_counter(A_CNT_RESYNC + 20'(8 * p), LAT_COUNTER, $sformatf("resynchronizations port %0d", p));
      add_counter(A_CNT_DEMOTED + 20'(8 * p), LAT_COUNTER, $sformatf("demotions port %0d", p));
      for (int c = 0; c < 8; c++)
        add_counter(A_CNT_PEAK + 20'(32'h40 * p + 8 * c), LAT_COUNTER, $sformatf("peak port %0d queue %0d", p, c));
    end
    add_counter(A_CNT_ECC_CORRECTED, LAT_COUNTER, "corrected errors");
    add_counter(A_CNT_ECC_DATA, LAT_COUNTER, "data double errors");
    add_counter(A_CNT_ECC_FATAL, LAT_COUNTER, "pointer double errors");
    add(20'h80558, K_RESERVED, 0, '1, 0, 0, "unlisted global counter");
    add(20'h805FC, K_RESERVED, 0, '1, 0, 0, "unlisted global counter");
    add(20'h80700, K_RESERVED, 0, '1, 0, 0, "unlisted counter");
    add(20'h8FFFC, K_RESERVED, 0, '1, 0, 0, "unlisted counter");
    for (int f = 0; f < 64; f++) begin
      for (int p = 0; p < 4; p++) begin
        string where = $sformatf("interface %0d port %0d", f, p);
        bit [19:0] base = A_CNT_IFACE + 20'(32'h80 * f + 32'h20 * p);
        add_counter(base, LAT_IFACE_COUNTER, {where, " late"});
        add_counter(base + 8, LAT_IFACE_COUNTER, {where, " early"});
        add_counter(base + 16, LAT_IFACE_COUNTER, {where, " over budget"});
        if ((f + p) % 16 == 0) add(base + 24, K_RESERVED, 0, '1, 0, 0, "unlisted interface counter");
      end
    end
    add(20'h92000, K_RESERVED, 0, '1, 0, 0, "unlisted");
    add(20'hA0000, K_RESERVED, 0, '1, 0, 0, "unlisted");
    add(20'hFFFFC, K_RESERVED, 0, '1, 0, 0, "unlisted");
`ifdef GT_MPLS_ONLY
    add(20'h40000, K_RESERVED, 0, '1, 0, 0, "flow table range without the regulator");
    add(20'h7FFFC, K_RESERVED, 0, '1, 0, 0, "flow table range without the regulator");
    add(flow_counter(0, 0), K_RESERVED, 0, '1, 0, 0, "flow counter without the regulator");
    add(flow_counter(3, 5) + 4, K_RESERVED, 0, '1, 0, 0, "flow counter without the regulator");
`else
    for (int q = 0; q < 4; q++) begin
      add_counter(flow_counter(q, 0), LAT_FLOW_COUNTER, $sformatf("pipe %0d flow 0 over contract", q));
      add_counter(flow_counter(q, FLOWS_PER_PIPE - 1), LAT_FLOW_COUNTER,
                  $sformatf("pipe %0d last flow over contract", q));
      add(flow_counter(q, FLOWS_PER_PIPE), K_RESERVED, 0, '1, 0, 0, "flow counter past the last flow");
      add(flow_counter(q, FLOWS_PER_PIPE) + 4, K_RESERVED, 0, '1, 0, 0, "flow counter past the last flow");
    end
`endif
  endfunction

  // Read every address of the map and compare with its reset value and response
  int latency_errors;
  task automatic check_reset_map(bit tables_only_known);
    int n = 0;
    foreach (regs[i]) begin
      bit [31:0] value;
      bit [1:0] resp;
      int latency;
      reg_t r = regs[i];
      axil_read_full(r.addr, 0, value, resp, latency);
      if (r.kind == K_RESERVED) begin
        check(resp == SLVERR && value == 0, $sformatf("unlisted 0x%05h (%s) read answered %0d with 0x%08h", r.addr,
                                                      r.name, resp, value));
      end else begin
        check(resp == OKAY, $sformatf("%s (0x%05h) read answered %0d", r.name, r.addr, resp));
        check((value & r.known_mask) == (r.reset_value & r.known_mask),
              $sformatf("%s (0x%05h) reads 0x%08h, expected its reset value 0x%08h under mask 0x%08h", r.name, r.addr,
                        value, r.reset_value, r.known_mask));
        if (r.latency != 0) begin
          if (latency != r.latency) latency_errors++;
          check(latency == r.latency, $sformatf("%s (0x%05h) read took %0d clocks, expected %0d", r.name, r.addr,
                                                latency, r.latency));
        end
      end
      n++;
      if (n % 1000 == 0) $display("tb_regs: %0d of %0d addresses read, clock %0d, %0d checks", n, regs.size(), clock,
                                  checks);
    end
  endtask

  // Write an interface table entry, word 0 then word 1
  task automatic write_entry(int bank, int iface, int port, bit [31:0] word0, bit [31:0] word1);
    write_ok(iface_entry(bank, iface, port), word0);
    write_ok(iface_entry(bank, iface, port) + 4, word1);
  endtask

  task automatic write_entry_at(bit [19:0] addr, bit [31:0] word0, bit [31:0] word1);
    write_ok(addr, word0);
    write_ok(addr + 4, word1);
  endtask

  // Walking ones and zeros over one register
  task automatic walk(reg_t r);
    bit [31:0] value;
    bit [31:0] pattern;
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 32; i++) begin
        pattern = pass == 0 ? 32'h1 << i : ~(32'h1 << i);
        if (r.addr == A_INJECT) pattern[0] = 0;
        if (r.kind == K_TABLE1) begin
          write_ok(r.addr - 4, 32'h0);
          write_ok(r.addr, pattern);
        end else if (r.kind == K_TABLE0) begin
          write_ok(r.addr, pattern);
          write_ok(r.addr + 4, 32'h0);
        end else begin
          write_ok(r.addr, pattern);
        end
        read_ok(r.addr, value);
        check(value == (pattern & r.write_mask), $sformatf("%s (0x%05h) wrote 0x%08h, read 0x%08h, expected 0x%08h",
                                                            r.name, r.addr, pattern, value, pattern & r.write_mask));
      end
    end

    // Restore the reset value
    if (r.kind == K_TABLE0 || r.kind == K_TABLE1) write_entry_at(r.addr & ~20'h7, 32'h0, 32'h0);
    else write_ok(r.addr, r.reset_value);
  endtask

  // Pattern unique to an address
  function automatic bit [31:0] pattern_of(bit [19:0] addr, int salt);
    bit [31:0] x = {12'(salt), addr} * 32'h9E37_79B1;
    return x ^ (x >> 15) ^ 32'h5A5A_0000;
  endfunction

  // Test 1: reset values, responses and write/read-back
  task automatic test_reset_values();
    bit [31:0] value;
    bit [1:0] resp;
    int latency;

    // Read before initialization can end
    axil_read_full(A_INIT_STATUS, 1, value, resp, latency);
    check(resp == OKAY && value == 0, $sformatf("INIT_STATUS on the first clock reads 0x%08h resp %0d", value, resp));
    read_ok(A_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS before initialization ends reads 0x%08h", value));
    wait_init();
    check(irq == 0, "irq high with every source masked at reset");

    $display("tb_regs: reading %0d addresses for their reset values", regs.size());
    check_reset_map(0);

    // Walk every bit of one register of each kind
    $display("tb_regs: walking ones and zeros, clock %0d", clock);
    foreach (regs[i]) begin
      reg_t r = regs[i];
      bit pick = 0;
      if (r.kind == K_RW && r.addr < A_PORT_SETTINGS) pick = 1;
      if (r.kind == K_RW && r.addr >= port_reg(1, 1, 0) && r.addr < port_reg(1, 1, 'h400) &&
          (r.addr[9:0] < 'h24 || r.addr[9:0] == 'h03C || r.addr[9:0] == 'h040 || r.addr[9:0] == 'h05C ||
           r.addr[9:0] == 'h100 || r.addr[9:0] == 'h1FC))
        pick = 1;
      if ((r.kind == K_TABLE0 || r.kind == K_TABLE1) && r.addr[19:0] >= iface_entry(1, 37, 2) &&
          r.addr <= iface_entry(1, 37, 2) + 4)
        pick = 1;
      if (pick) walk(r);
    end
    write_ok(A_IRQ_MASK, 32'hFFF);
    write_ok(A_PORT_ENABLE, 32'h0);
    for (int p = 0; p < 4; p++) write_ok(A_SWAP + 20'(32'h20 * p), 32'h0);

    // Read-only registers ignore writes and answer OKAY
    $display("tb_regs: writes to read-only registers and unlisted addresses, clock %0d", clock);
    foreach (regs[i]) begin
      reg_t r = regs[i];
      if (r.kind == K_RO || r.kind == K_COUNTER || r.kind == K_RESERVED) begin
        axil_write_full(r.addr, 32'hFFFF_FFFF, 4'hF, 0, resp, latency);
        if (r.kind == K_RESERVED) begin
          check(resp == SLVERR, $sformatf("write to unlisted 0x%05h answered %0d", r.addr, resp));
        end else begin
          check(resp == OKAY, $sformatf("write to read-only %s (0x%05h) answered %0d", r.name, r.addr, resp));
          if (r.kind == K_RO) begin
            check(latency == LAT_REG_WRITE, $sformatf("write to %s took %0d clocks", r.name, latency));
            read_ok(r.addr, value);
            check(value == r.reset_value, $sformatf("%s (0x%05h) changed to 0x%08h by a write", r.name, r.addr, value));
          end
        end
      end
    end
    check_reset_map(0);

    // Unique value into every writable field
    $display("tb_regs: unique values into every writable register, clock %0d", clock);
    foreach (regs[i]) begin
      reg_t r = regs[i];
      if (r.kind == K_RW && r.addr != A_PORT_ENABLE && r.addr != A_IRQ_MASK && r.addr[19:8] != 12'h001) begin
        // Keep go clear so that no error is injected
        axil_write_full(r.addr, pattern_of(r.addr, 1) & ~(r.addr == A_INJECT ? 32'h1 : 32'h0), 4'hF, 0, resp,
                        latency);
        check(resp == OKAY && latency == LAT_REG_WRITE,
              $sformatf("write to %s answered %0d after %0d clocks", r.name, resp, latency));
      end else if (r.kind == K_TABLE0) begin
        write_ok(r.addr, pattern_of(r.addr, 1));
        axil_write_full(r.addr + 4, pattern_of(r.addr + 4, 1), 4'hF, 0, resp, latency);
        check(resp == OKAY && latency == LAT_TABLE_WRITE,
              $sformatf("write to %s word 1 answered %0d after %0d clocks", r.name, resp, latency));
      end
    end
    foreach (regs[i]) begin
      reg_t r = regs[i];
      if (r.kind == K_RW && r.addr != A_PORT_ENABLE && r.addr != A_IRQ_MASK && r.addr[19:8] != 12'h001 ||
          r.kind == K_TABLE0 || r.kind == K_TABLE1) begin
        bit [31:0] want = pattern_of(r.addr, 1) & r.write_mask;
        if (r.addr == A_INJECT) want = (pattern_of(r.addr, 1) & ~32'h1) & r.write_mask;
        read_ok(r.addr, value);
        check(value == want, $sformatf("%s (0x%05h) reads 0x%08h, expected 0x%08h", r.name, r.addr, value, want));
      end
    end

    // Strobes: plain registers take only the strobed bytes, table entries take all
    $display("tb_regs: write strobes, clock %0d", clock);
    write_ok(A_ALPHA, 32'h1122_3344);
    for (int s = 0; s < 16; s++) begin
      bit [31:0] want;
      axil_write_full(A_ALPHA, 32'hA5C3_E187 ^ s, 4'(s), 0, resp, latency);
      check(resp == OKAY, "strobed write answered an error");
      for (int k = 0; k < 4; k++) want[8*k+:8] = s[k] ? (32'hA5C3_E187 ^ s) >> (8 * k) : 32'h1122_3344 >> (8 * k);
      read_ok(A_ALPHA, value);
      check(value == want, $sformatf("ALPHA after strobes %b reads 0x%08h, expected 0x%08h", s[3:0], value, want));
      write_ok(A_ALPHA, 32'h1122_3344);
    end
    axil_write_full(iface_entry(0, 5, 1), 32'h1234_0561, 4'h1, 0, resp, latency);
    axil_write_full(iface_entry(0, 5, 1) + 4, 32'h00AB_CDEF, 4'h2, 0, resp, latency);
    expect_reg(iface_entry(0, 5, 1), 32'h3FFF_0771, 32'h1234_0561, "entry written with strobes, word 0");
    expect_reg(iface_entry(0, 5, 1) + 4, 32'h00FF_FFFF, 32'h00AB_CDEF, "entry written with strobes, word 1");

    // Word 0 alone changes nothing, and the staging register is shared
    write_ok(iface_entry(1, 9, 3), 32'h0000_0000);
    write_ok(iface_entry(1, 9, 3) + 4, 32'h0000_0000);
    write_ok(iface_entry(1, 9, 3), 32'h0001_0101);
    expect_reg(iface_entry(1, 9, 3), '1, 32'h0, "entry after a word 0 write alone");
    write_ok(iface_entry(1, 10, 0), 32'h0002_0231);
    write_ok(iface_entry(1, 9, 3) + 4, 32'h0000_0777);
    expect_reg(iface_entry(1, 9, 3), '1, 32'h0002_0231, "entry takes the last word 0 written to any entry");
    expect_reg(iface_entry(1, 9, 3) + 4, '1, 32'h0000_0777, "entry word 1");
    expect_reg(iface_entry(1, 10, 0), 32'h3FFF_0771, pattern_of(iface_entry(1, 10, 0), 1),
               "entry whose word 0 was staged but not committed");

    // Reset again: registers back to reset values, enable and tag mode cleared
    $display("tb_regs: second reset, clock %0d", clock);
    reset_dut(8);
    wait_init();
    check_reset_map(0);
  endtask

  // Port settings for traffic, both banks alike
  task automatic setup_ports(int n, int tc_ns, int dmin, int dmax);
    bit [31:0] value;
    for (int p = 0; p < 4; p++) begin
      for (int b = 0; b < 2; b++) begin
        write_ok(port_reg(p, b, 'h000), 32'(tc_ns) << 16 | 32'(n));
        write_ok(port_reg(p, b, 'h004), 0);
        write_ok(port_reg(p, b, 'h008), 0);
        write_ok(port_reg(p, b, 'h00C), 32'(dmax) << 24 | 32'(dmin) << 16 | 32'(dmax) << 8 | 32'(dmin));
        write_ok(port_reg(p, b, 'h010), 32'd200 << 16 | 32'd100);
        write_ok(port_reg(p, b, 'h014), 32'd400);
        write_ok(port_reg(p, b, 'h018), 32'd80000 << 12 | 32'd24);
        write_ok(port_reg(p, b, 'h01C), 0);
        for (int c = 0; c < 8; c++) write_ok(port_reg(p, b, 'h020 + 4 * c), 32'd1536);
      end
      write_ok(A_RESERVE_CELLS + 20'(4 * p), 2000);
    end
    write_ok(A_SHARED_CELLS, 6000);
    write_ok(A_ALPHA, 32'h8888_8888);
    write_ok(A_IFACE_PIPE, 32'h0000_00E4);
    write_ok(A_PORT_ENABLE, 32'hF);
    for (int p = 0; p < 4; p++) begin
      int polls = 0;
      do begin
        read_ok(A_SWAP + 20'(32'h20 * p + 8), value);
        polls++;
      end while (!value[0] && polls < 1000);
      check(value[0] && value[11:8] == n, $sformatf("port %0d PORT_STATUS 0x%08h after enable", p, value));
    end
  endtask

  // Wait until every offered frame is in and the egress ports are quiet
  task automatic drain(int quiet_clocks);
    int quiet = 0;
    longint start = clock;
    while (quiet < quiet_clocks && clock - start < 200000) begin
      @(posedge clk);
      if (pipes_busy() || m_tvalid[0] || m_tvalid[1] || m_tvalid[2] || m_tvalid[3]) quiet = 0;
      else quiet++;
    end
    check(!pipes_busy(), "frames still waiting at the ingress pipes");
  endtask

  // Interrupt line against status and mask, at a quiet moment
  task automatic check_irq_level(string when);
    bit [31:0] status;
    bit [31:0] mask;
    read_ok(A_IRQ_MASK, mask);
    read_ok(A_IRQ_STATUS, status);
    @(posedge clk);
    check(irq == |(status & ~mask & IRQ_ALL), $sformatf("%s: irq %0d with status 0x%03h and mask 0x%03h", when, irq,
                                                          status, mask));
  endtask

  // irq sampled on the latest rising edge
  bit irq_history[1];
  longint irq_rise_clock;
  bit irq_previous;
  always @(posedge clk) begin
    irq_history[0] <= irq;
    if (rst_n && irq && !irq_previous) irq_rise_clock <= clock;
    irq_previous <= irq;
  end

  // Clocks from a register write taking effect to irq following it, as seen
  int irq_delay = -1;

  // Write a register and check irq on the clock bvalid rises and the next one
  task automatic write_irq_step(bit [19:0] addr, bit [31:0] data, bit expect_before, bit expect_after, string what);
    bit [1:0] resp;
    int latency;
    bit at_b;
    bit next;
    axil_write_full(addr, data, 4'hF, 0, resp, latency);
    // The task returns at the falling edge after the bvalid clock
    at_b = irq_history[0];
    @(posedge clk);
    next = irq;
    check(resp == OKAY, {what, ": write answered an error"});
    if (irq_delay < 0 && expect_before != expect_after) begin
      irq_delay = at_b == expect_after ? 0 : next == expect_after ? 1 : 2;
      $display("tb_regs: irq follows a register write %0d clocks after bvalid rises", irq_delay);
    end
    check(at_b == expect_before && next == expect_after, $sformatf("%s: irq %0d on the bvalid clock and %0d after, expected %0d then %0d",
                                                     what, at_b, next, expect_before, expect_after));
  endtask

  // Watch irq over a span: it must stay low
  bit watch_irq_low;
  int irq_high_while_masked;
  always @(posedge clk) if (watch_irq_low && irq) irq_high_while_masked++;

  // Send one best-effort frame from pipe 0 to port 0 and wait for it
  task automatic send_and_wait(int length, output tb_frame sent, output tb_frame seen);
    int count_before = egress_frames[0].size();
    longint start = clock;
    sent = make_frame(length, 0, 0, 0, 0, 32'hC0DE_0000 + length);
    offer(0, sent);
    while (egress_frames[0].size() == count_before && clock - start < 5000) @(posedge clk);
    seen = egress_frames[0].size() != count_before ? egress_frames[0][$] : null;
    if (seen == null) begin
      bit [31:0] word;
      $display("tb_regs: frame not out, pipe 0 busy %0d, tready %b, frames in %0d", current[0] != null, s_tready[0],
               frames_in[0]);
      read_ok(A_SWAP + 20'h08, word);
      $display("tb_regs: port 0 status 0x%08h", word);
      for (int r = 1; r < 22; r++) begin
        longint drops;
        read64(A_CNT_DROP + 20'(8 * r), drops);
        if (drops != 0) $display("tb_regs: port 0 drops for reason %0d: %0d", r, drops);
      end
    end
  endtask

  // Test 2: interrupt sources, mask, write-one-to-clear
  task automatic test_irq();
    bit [31:0] value;
    bit [31:0] status;
    longint count;
    tb_frame sent;
    tb_frame seen;

    // Initialization done sets bit 11, masked at reset
    read_ok(A_IRQ_STATUS, value);
    check(value[IRQ_INIT_DONE] == 0, $sformatf("IRQ_STATUS 0x%08h before initialization ends", value));
    wait_init();
    read_ok(A_IRQ_STATUS, value);
    check(value == 32'h800, $sformatf("IRQ_STATUS 0x%08h after initialization, expected 0x800", value));
    check(irq == 0, "irq high while masked");
    write_irq_step(A_IRQ_MASK, 32'h7FF, 0, 1, "unmask bit 11");
    write_irq_step(A_IRQ_MASK, 32'hFFF, 1, 0, "mask bit 11");
    write_irq_step(A_IRQ_MASK, 32'h000, 0, 1, "unmask all");
    write_irq_step(A_IRQ_STATUS, 32'h7FF, 1, 1, "write 1 to every other bit");
    expect_reg(A_IRQ_STATUS, '1, 32'h800, "IRQ_STATUS after clearing other bits");
    write_irq_step(A_IRQ_STATUS, 32'h000, 1, 1, "write 0 to IRQ_STATUS");
    write_irq_step(A_IRQ_STATUS, 32'h800, 1, 0, "clear bit 11");
    expect_reg(A_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after clearing bit 11");

    // Port setup
    $display("tb_regs: port setup and bank swaps, clock %0d", clock);
    write_ok(A_IRQ_MASK, IRQ_ALL & ~32'h20);
    setup_ports(4, 2000, 0, 3);
    check_irq_level("after enable");
    drive_enable = 1;
    write_ok(A_IRQ_MASK, 32'h0);
    // Single-bit error in frame data: corrected, counted, frame intact
    $display("tb_regs: single-bit error in frame data, clock %0d", clock);
    write_ok(A_INJECT, 32'h1);
    expect_reg(A_INJECT, '1, 32'h0, "INJECT after go, memory 0");
    send_and_wait(256, sent, seen);
    check(seen != null, "frame after a single-bit injection did not leave");
    if (seen != null) begin
      check(seen.data == sent.data && seen.tuser[0] == 0, "frame after a single-bit injection changed or aborted");
    end
    wait_clocks(20);
    expect_reg(A_IRQ_STATUS, '1, 32'h100, "IRQ_STATUS after a corrected error");
    check(irq == 1, "irq low with the corrected-error bit set and unmasked");
    expect_counter(A_CNT_ECC_CORRECTED, 1, "corrected errors");
    write_irq_step(A_IRQ_STATUS, 32'h100, 1, 0, "clear the corrected-error bit");

    // Double-bit error in frame data: frame aborted and counted
    $display("tb_regs: double-bit error in frame data, clock %0d", clock);
    write_ok(A_INJECT, 32'h11);
    expect_reg(A_INJECT, '1, 32'h10, "INJECT after go, double, memory 0");
    send_and_wait(256, sent, seen);
    check(seen != null && seen.tuser[0] == 1, "frame with a double-bit data error not aborted at the MAC");
    wait_clocks(20);
    expect_reg(A_IRQ_STATUS, '1, 32'h200, "IRQ_STATUS after a data double error");
    expect_counter(A_CNT_ECC_DATA, 1, "data double errors");
    expect_counter(A_CNT_SENT + 20'h20, 1, "best-effort frames sent on port 0, aborted one left out");
    write_irq_step(A_IRQ_MASK, 32'h200, 1, 0, "mask the data-error bit");
    write_irq_step(A_IRQ_STATUS, 32'h200, 0, 0, "clear the masked data-error bit");

    // Swaps of ports 0 and 1 on one boundary
    write_ok(A_IRQ_MASK, IRQ_ALL & ~32'h20);
    begin
      bit [31:0] bcount;
      bit [31:0] target;
      longint event_clock;
      longint first_event;
      int first_target;
      read_ok(A_SWAP + 20'h0C, bcount);
      target = bcount + 3;
      first_target = target;
      for (int p = 0; p < 2; p++) begin
        write_ok(A_SWAP + 20'(32'h20 * p + 4), target);
        write_ok(A_SWAP + 20'(32'h20 * p), 1);
      end
      do @(posedge clk); while (irq == 0 && clock < max_clocks);
      // The event is dated by the write-to-irq delay seen above
      first_event = clock - irq_delay;
      $display("tb_regs: swap to count %0d raised irq at clock %0d", target, clock);
      expect_reg(A_IRQ_STATUS, '1, 32'h30, "IRQ_STATUS after the swap of ports 0 and 1");
      expect_reg(A_SWAP + 20'h08, 32'h2, 32'h2, "port 0 active bank after the swap");
      expect_reg(A_SWAP + 20'h28, 32'h2, 32'h2, "port 1 active bank after the swap");
      expect_reg(A_SWAP + 20'h48, 32'h2, 32'h0, "port 2 active bank without a swap");
      write_irq_step(A_IRQ_STATUS, 32'h20, 1, 0, "clear the swap bit of port 1");
      expect_reg(A_IRQ_STATUS, '1, 32'h10, "masked swap bit of port 0 kept");

      // Clear bit 4 on the clock its next swap sets it. With bit 4 alone
      // unmasked, irq shows the outcome: a drop and a later rise means the
      // clear came first, a drop alone that the event came first, and no
      // drop that the event and the clear met and the bit stayed set.
      write_ok(A_SWAP + 20'h20, 0);
      write_ok(A_IRQ_MASK, IRQ_ALL & ~32'h10);
      check(irq == 1, "irq low with the swap bit of port 0 set and unmasked");
      begin
        longint previous_event = first_event;
        int previous_target = first_target;
        longint drift = 0;
        bit met = 0;
        for (int trial = 0; trial < 8 && !met; trial++) begin
          bit [1:0] resp;
          int latency;
          longint predicted;
          bit dropped;
          longint rise = -1;
          bit [31:0] port_before;
          bit [31:0] port_after;
          read_ok(A_SWAP + 20'h08, port_before);
          target = target + 2;
          write_ok(A_SWAP, 0);
          write_ok(A_SWAP + 4, target);
          write_ok(A_SWAP, 1);
          predicted = previous_event + longint'(target - previous_target) * 800 + drift;
          while (clock < predicted - LAT_REG_WRITE - 1) @(posedge clk);
          @(negedge clk);
          axil_write_full(A_IRQ_STATUS, 32'h10, 4'hF, 1, resp, latency);
          dropped = irq_history[0] == 0;
          while (clock < predicted + 300) begin
            @(posedge clk);
            if (!dropped && !irq) dropped = 1;
            else if (dropped && irq && rise < 0) rise = clock;
          end
          read_ok(A_IRQ_STATUS, status);
          read_ok(A_SWAP + 20'h08, port_after);
          check(port_after[1] != port_before[1], $sformatf("port 0 did not swap at count %0d", target));
          if (!dropped) begin
            met = 1;
            check(status[4] == 1, "bit 4 clear although irq never dropped");
            $display("tb_regs: clear at clock %0d met the swap event, bit 4 stayed set", last_b_clock);
          end else if (rise >= 0) begin
            event_clock = rise - irq_delay;
            check(status[4] == 1 && event_clock > last_b_clock,
                  $sformatf("bit 4 is %0d after a clear at %0d and an event at %0d", status[4], last_b_clock,
                            event_clock));
            drift = 0;
            previous_event = event_clock;
            previous_target = target;
            $display("tb_regs: clear at clock %0d, swap event later at %0d", last_b_clock, event_clock);
          end else begin
            check(status[4] == 0, "bit 4 set although irq stayed low");
            $display("tb_regs: clear at clock %0d came after the swap event (predicted %0d)", last_b_clock, predicted);
            drift = drift - 1;
            // Set bit 4 again with a swap
            target = target + 2;
            write_ok(A_SWAP, 0);
            write_ok(A_SWAP + 4, target);
            write_ok(A_SWAP, 1);
            do @(posedge clk); while (irq == 0 && clock < predicted + 4000);
            check(irq == 1, "swap did not set bit 4 again");
            previous_event = clock - irq_delay;
            previous_target = target;
          end
        end
        check(met, "no clear of bit 4 met its swap event on one clock in eight trials");
      end
      for (int p = 0; p < 2; p++) write_ok(A_SWAP + 20'(32'h20 * p), 0);
      write_ok(A_IRQ_STATUS, 32'h30);
    end

    // A swap that moves the phase of port 2 by three cycles breaks its ID sequence
    $display("tb_regs: swap of port 2 onto a grid shifted by three cycles, clock %0d", clock);
    write_ok(A_IRQ_MASK, IRQ_ALL);
    write_ok(A_IRQ_STATUS, IRQ_ALL);
    begin
      bit [31:0] port_status;
      bit [31:0] bcount;
      read_ok(A_SWAP + 20'h48, port_status);
      write_ok(port_reg(2, port_status[1] ? 0 : 1, 'h004), 32'd6000);
      read_ok(A_SWAP + 20'h4C, bcount);
      write_ok(A_SWAP + 20'h44, bcount + 3);
      write_ok(A_SWAP + 20'h40, 1);
      wait_clocks(4 * 800);
      expect_reg(A_SWAP + 20'h48, 32'h2, ~port_status & 32'h2, "port 2 active bank after the phase swap");
      expect_reg(A_IRQ_STATUS, '1, 32'h44, "swap and resynchronization bits of port 2");
      // The cycle timer page counts no resynchronization for a swap
      expect_counter(A_CNT_RESYNC + 20'h10, 0, "resynchronizations of port 2 after the phase swap");
      write_ok(A_SWAP + 20'h40, 0);
      write_ok(A_IRQ_STATUS, 32'h44);
    end

    // A PTP step of ten cycles resynchronizes every enabled port, masked
    $display("tb_regs: PTP step with every source masked, clock %0d", clock);
    write_irq_step(A_IRQ_MASK, IRQ_ALL, 0, 0, "mask all");
    expect_reg(A_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS before the step");
    irq_high_while_masked = 0;
    watch_irq_low = 1;
    pending_step_ns = 20000;
    wait_clocks(1000);
    watch_irq_low = 0;
    check(irq_high_while_masked == 0, $sformatf("irq high on %0d clocks while every source was masked",
                                                irq_high_while_masked));
    expect_reg(A_IRQ_STATUS, '1, 32'hF, "resynchronization bits after a step of ten cycles");
    for (int p = 0; p < 4; p++)
      expect_counter(A_CNT_RESYNC + 20'(8 * p), 1, $sformatf("resynchronizations port %0d", p));
    write_irq_step(A_IRQ_MASK, IRQ_ALL & ~32'h5, 0, 1, "unmask ports 0 and 2");
    write_irq_step(A_IRQ_STATUS, 32'h1, 1, 1, "clear port 0 with port 2 pending");
    expect_reg(A_IRQ_STATUS, '1, 32'hE, "IRQ_STATUS after clearing port 0");
    write_irq_step(A_IRQ_STATUS, 32'h4, 1, 0, "clear port 2");
    expect_reg(A_IRQ_STATUS, '1, 32'hA, "masked bits 1 and 3 kept");
    write_irq_step(A_IRQ_MASK, 32'h0, 0, 1, "unmask all with bits 1 and 3 set");
    write_irq_step(A_IRQ_MASK, IRQ_ALL & ~32'h2, 1, 1, "mask all but bit 1");
    write_irq_step(A_IRQ_STATUS, 32'h2, 1, 0, "clear bit 1");
    write_irq_step(A_IRQ_STATUS, 32'h8, 0, 0, "clear masked bit 3");
    expect_reg(A_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after clearing resynchronizations");

    // A backward step inside one cycle keeps the cycle, and one of ten cycles resynchronizes every port
    $display("tb_regs: backward PTP steps of 500 ns and of ten cycles, clock %0d", clock);
    pending_step_ns = -500;
    wait_clocks(1000);
    expect_reg(A_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after a backward step of 500 ns");
    for (int p = 0; p < 4; p++)
      expect_counter(A_CNT_RESYNC + 20'(8 * p), 1, $sformatf("resynchronizations of port %0d after 500 ns back", p));
    pending_step_ns = -20000;
    wait_clocks(1000);
    expect_reg(A_IRQ_STATUS, '1, 32'hF, "resynchronization bits after a backward step of ten cycles");
    for (int p = 0; p < 4; p++)
      expect_counter(A_CNT_RESYNC + 20'(8 * p), 2, $sformatf("resynchronizations of port %0d after ten cycles back", p));
    write_ok(A_IRQ_STATUS, 32'hF);
    write_ok(A_IRQ_MASK, 32'h0);
    wait_clocks(200);

    // Double-bit error in a cell link: fatal
    $display("tb_regs: double-bit error in a cell link, clock %0d", clock);
    write_ok(A_IRQ_MASK, 32'h0);
    write_ok(A_INJECT, 32'h13);
    send_and_wait(1024, sent, seen);
    wait_clocks(200);
    read_ok(A_IRQ_STATUS, status);
    check(status[IRQ_ECC_FATAL] == 1, $sformatf("IRQ_STATUS 0x%03h after a double error in a cell link", status));
    check(irq == 1, "irq low with the fatal bit set");
    expect_counter(A_CNT_ECC_FATAL, 1, "pointer double errors");

    // Reset clears the fatal state
    reset_dut(8);
    wait_init();
    expect_reg(A_IRQ_STATUS, '1, 32'h800, "IRQ_STATUS after reset");
    expect_reg(A_IRQ_MASK, '1, 32'hFFF, "IRQ_MASK after reset");
    expect_counter(A_CNT_ECC_FATAL, 0, "pointer double errors after reset");
    check(irq == 0, "irq after reset");
  endtask

  // First-clock accesses: a write and a read together, right after reset ends
  task automatic first_clock_access(bit [31:0] data);
    bit [1:0] wresp;
    bit [1:0] rresp;
    bit [31:0] rdata;
    int wlat;
    int rlat;
    longint first = clock;
    fork
      axil_write_full(A_SHARED_CELLS, data, 4'hF, 1, wresp, wlat);
      axil_read_full(A_SHARED_CELLS, 1, rdata, rresp, rlat);
    join
    check(last_aw_clock == first, $sformatf("write taken at clock %0d, the first clock after reset is %0d",
                                            last_aw_clock, first));
    check(wresp == OKAY && wlat == LAT_REG_WRITE, $sformatf("first-clock write answered %0d after %0d clocks", wresp,
                                                            wlat));
    check(rresp == OKAY && rdata == (data & 32'h7FFF),
          $sformatf("first-clock read answered %0d with 0x%08h, expected the written 0x%08h", rresp, rdata,
                    data & 32'h7FFF));
    check(last_r_clock > last_b_clock, "first-clock read served before the write");
    expect_reg(A_ID, '1, 32'h4754_4346, "ID after a first-clock access");
  endtask

  // Offer best-effort frames on every pipe to every port
  task automatic offer_traffic(int per_pipe);
    for (int i = 0; i < 4; i++)
      for (int k = 0; k < per_pipe; k++)
        offer(i, make_frame(60 + $urandom_range(0, 700), (i + k) % 4, i, k % 8, 0, i << 24 | k));
  endtask

  function automatic void clear_traffic_counts();
    for (int i = 0; i < 4; i++) begin
      frames_in[i] = 0;
      frames_in_to_port[i] = 0;
      bytes_in_to_port[i] = 0;
      egress_count[i] = 0;
      egress_aborts[i] = 0;
      egress_bytes_total[i] = 0;
      egress_frames[i].delete();
      pipe_queue[i].delete();
    end
  endfunction

  // Test 3: accesses on the first clock after reset, also after a reset in mid-traffic
  task automatic test_first_clock();
    bit [31:0] value;
    check_reset_levels = 1;

    // Idle reset
    $display("tb_regs: write and read on the first clock after an idle reset, clock %0d", clock);
    first_clock_access(32'h0000_1357);

    // Ingress stays closed until initialization done shows on irq
    write_ok(A_IRQ_MASK, IRQ_ALL & ~(32'h1 << IRQ_INIT_DONE));
    check(tready_first < 0 && irq_first < 0, "initialization ended before its interrupt was unmasked");
    wait_init();
    $display("tb_regs: INIT_STATUS read as done at clock %0d", clock);
    wait_clocks(20);
    $display("tb_regs: initialization done on irq at clock %0d, first tready at clock %0d", irq_first, tready_first);
    check(irq_first >= 0 && tready_first >= irq_first - 1,
          $sformatf("tready high at clock %0d before initialization done at clock %0d", tready_first, irq_first));

    // Table write on the first clock waits for initialization, a read goes first
    rst_n = 0;
    wait_clocks(8);
    @(negedge clk);
    rst_n = 1;
    begin
      bit [1:0] wresp;
      bit [1:0] rresp;
      bit [31:0] rdata;
      int wlat;
      int rlat;
      fork
        axil_write_full(iface_entry(0, 3, 2) + 4, 32'h0012_3456, 4'hF, 1, wresp, wlat);
        begin
          @(negedge clk);
          axil_read_full(A_ID, 1, rdata, rresp, rlat);
        end
      join
      check(rresp == OKAY && rdata == 32'h4754_4346 && rlat == LAT_REG_READ,
            $sformatf("read behind a waiting table write answered %0d with 0x%08h after %0d clocks", rresp, rdata, rlat));
      check(last_r_clock < last_b_clock, "read waited for a table write held by initialization");
      check(wresp == OKAY, "table write on the first clock answered an error");
      expect_reg(A_INIT_STATUS, 32'h1, 32'h1, "INIT_STATUS when the waiting table write completed");
      expect_reg(iface_entry(0, 3, 2) + 4, 32'h00FF_FFFF, 32'h0012_3456, "table entry written on the first clock");
      expect_reg(iface_entry(0, 3, 2), 32'h71, 32'h0, "table entry word 0 from the reset staging register");
    end

    // Resets in mid-traffic, with a write and then a read outstanding
    for (int round = 0; round < 3; round++) begin
      bit [1:0] resp;
      int latency;
      int sent_before_reset;
      $display("tb_regs: reset in mid-traffic, round %0d, clock %0d", round, clock);
      setup_ports(4, 10000, 0, 3);
      clear_traffic_counts();
      drive_enable = 1;
      offer_traffic(1000);
      wait_clocks(1500 + 300 * round);
      check(frames_in[0] + frames_in[1] + frames_in[2] + frames_in[3] > 0, "no frame went in before the reset");
      check(egress_count[0] + egress_count[1] + egress_count[2] + egress_count[3] > 0,
            "no frame left before the reset");

      // Put an access in flight and reset two clocks after its address is taken
      @(negedge clk);
      if (round == 1) begin
        axil_arvalid = 1;
        axil_araddr = A_CNT_SENT + 20'h20;
        axil_rready = 1;
      end else begin
        axil_awvalid = 1;
        axil_awaddr = A_ALPHA;
        axil_wvalid = 1;
        axil_wdata = 32'h7777_7777;
        axil_wstrb = 4'hF;
        axil_bready = 1;
      end
      @(negedge clk);
      axil_awvalid = 0;
      axil_wvalid = 0;
      axil_arvalid = 0;
      @(negedge clk);
      check(clock - last_egress_clock < 200, $sformatf("no frame left in the 200 clocks before reset (last at %0d)",
                                                       last_egress_clock));
      rst_n = 0;

      // Hold beats on every pipe for most of reset, then drop them
      in_reset_transfers = 0;
      for (int i = 0; i < 4; i++)
        if (current[i] == null && pipe_queue[i].size() != 0) begin
          current[i] = pipe_queue[i].pop_front();
          beat_index[i] = 0;
        end
      sent_before_reset = frames_in[0] + frames_in[1] + frames_in[2] + frames_in[3];
      wait_clocks(14);
      check(s_tvalid[0] && s_tvalid[1] && s_tvalid[2] && s_tvalid[3], "pipes not offering beats in reset");
      @(negedge clk);
      drive_enable = 0;
      axil_idle();
      @(negedge clk);
      check(in_reset_transfers == 0, $sformatf("%0d beats taken while in reset", in_reset_transfers));
      clear_traffic_counts();
      rst_n = 1;
      first_clock_access(32'h0000_2468 + round);

      // Everything back to reset values, and traffic runs again
      wait_init();
      expect_reg(A_ALPHA, '1, 32'h0, "ALPHA after reset with a write in flight");
      expect_reg(A_PORT_ENABLE, '1, 32'h0, "PORT_ENABLE after reset");
      for (int p = 0; p < 4; p++) begin
        expect_counter(A_CNT_SENT + 20'(32'h40 * p + 32'h20), 0, $sformatf("best-effort frames of port %0d after reset", p));
        expect_reg(A_SWAP + 20'(32'h20 * p + 8), '1, 32'h0, $sformatf("PORT_STATUS %0d after reset", p));
      end
      setup_ports(4, 10000, 0, 3);
      drive_enable = 1;
      offer_traffic(20);
      drain(2000);
      for (int p = 0; p < 4; p++) begin
        check(egress_count[p] == frames_in_to_port[p] && egress_aborts[p] == 0,
              $sformatf("port %0d: %0d frames left, %0d aborted, %0d sent in after reset", p, egress_count[p],
                        egress_aborts[p], frames_in_to_port[p]));
        expect_counter(A_CNT_SENT + 20'(32'h40 * p + 32'h20), frames_in_to_port[p],
                       $sformatf("best-effort frames of port %0d after reset", p));
      end
      check(frames_in[0] + frames_in[1] + frames_in[2] + frames_in[3] == 80, "not every frame went in after reset");
      reset_dut(4);
      wait_init();
    end
    $display("tb_regs: reset level faults, %0d on the first clock of reset and %0d later", reset_violations_first,
             reset_violations_later);
  endtask

  // Test 4: 64-bit counters
  task automatic test_counters();
    tb_frame jumbo;
    longint value;
    longint previous = 0;
    bit [31:0] word;
    bit [31:0] status;
    int total;
    wait_init();
    setup_ports(4, 10000, 0, 3);
    clear_traffic_counts();
    drive_enable = 1;

    // Read the sent counter of port 0 low then high while frames keep leaving
    $display("tb_regs: sent counters under traffic, clock %0d", clock);
    for (int k = 0; k < 300; k++) offer(k % 4, make_frame(60 + $urandom_range(0, 1400), 0, k % 4, k % 8, 0, k));
    for (int i = 0; i < 4; i++)
      for (int k = 0; k < 60; k++) offer(i, make_frame(60 + $urandom_range(0, 1400), 1 + k % 3, i, k % 8, 0, 1000 + k));
    jumbo = make_frame(4000, 2, 2, 5, 0, 1100);
    offer(2, jumbo);
    for (int r = 0; r < 12; r++) begin
      bit [31:0] low;
      bit [31:0] high;
      int seen_before;
      wait_clocks(400);
      read_ok(A_CNT_SENT + 20'h20, low);
      seen_before = egress_count[0];
      wait_clocks(60);
      read_ok(A_CNT_SENT + 20'h24, high);
      check(high == 0, $sformatf("high word 0x%08h of a counter near %0d", high, low));
      check(low >= previous && low <= seen_before, $sformatf("low word %0d after %0d, with %0d frames seen at the MAC",
                                                             low, previous, seen_before));
      previous = low;
      // A high word read after another counter's low word returns that latch
      read_ok(A_CNT_SENT + 20'h28, low);
      read_ok(A_CNT_SENT + 20'h64, high);
      check(high == 0, $sformatf("latch after the bytes counter of port 0 reads 0x%08h", high));
    end
    check(previous > 0, "the sent counter of port 0 never moved");
    drain(3000);
    begin
      int found = 0;
      for (int k = 0; k < egress_frames[2].size(); k++)
        if (egress_frames[2][k].data.size() == 4000) begin
          found++;
          check(egress_frames[2][k].data == jumbo.data, "best-effort frame of 4,000 bytes changed on its way");
        end
      check(found == 1, $sformatf("best-effort frame of 4,000 bytes left port 2 %0d times", found));
    end
    for (int p = 0; p < 4; p++) begin
      check(egress_count[p] == frames_in_to_port[p], $sformatf("port %0d: %0d frames left, %0d sent in", p,
                                                               egress_count[p], frames_in_to_port[p]));
      expect_counter(A_CNT_SENT + 20'(32'h40 * p + 32'h20), frames_in_to_port[p],
                     $sformatf("best-effort frames sent on port %0d", p));
      expect_counter(A_CNT_SENT + 20'(32'h40 * p + 32'h28), bytes_in_to_port[p],
                     $sformatf("best-effort bytes sent on port %0d", p));
      expect_counter(A_CNT_SENT + 20'(32'h40 * p), 0, $sformatf("DetNet frames sent on port %0d", p));
    end

    // Drop counters from frames the parser and the mapper refuse
    $display("tb_regs: drop counters, clock %0d", clock);
    for (int k = 0; k < 7; k++) offer(1, make_frame(40, 1, 1, 0, 0, 2000 + k));
    for (int k = 0; k < 5; k++) offer(2, make_frame(200, 2, 2, 12, 0, 3000 + k));
    write_ok(A_PORT_ENABLE, 32'h7);
    for (int k = 0; k < 9; k++) offer(3, make_frame(300, 3, 3, 1, 0, 4000 + k));
    drain(2000);
    expect_counter(A_CNT_DROP + 20'(32'h100 * 1 + 8 * 1), 7, "runt drops on port 1");
    expect_counter(A_CNT_DROP + 20'(32'h100 * 2 + 8 * 4), 5, "bad-class drops on port 2");
    expect_counter(A_CNT_DROP + 20'(32'h100 * 3 + 8 * 21), 9, "port-disabled drops on port 3");
    write_ok(A_PORT_ENABLE, 32'hF);

    // DetNet frames into one cycle queue: peak cells, clear on read, late and early
    $display("tb_regs: cycle queue peak, late and early, clock %0d", clock);
    for (int b = 0; b < 2; b++) begin
      write_ok(port_reg(0, b, 'h00C), 32'h0201_0201);
      write_entry(b, 0, 0, 32'h3FFF_0001, 32'h00FF_FFFF);
    end
    begin
      int current_id;
      int target;
      int queued = 10;
      longint start = clock;
      // Start well inside a cycle
      while (!((ptp_ns % 10000) > 1000 && (ptp_ns % 10000) < 3000) && clock - start < 10000) @(posedge clk);
      read_ok(A_SWAP + 20'h08, word);
      current_id = int'(word[6:4]);
      target = (current_id + 2) % 4;
      for (int k = 0; k < queued; k++) offer(0, make_mpls(60, 0, 0, target, 5000 + k));
      for (int k = 0; k < 3; k++) offer(0, make_mpls(60, 0, 0, current_id, 6000 + k));
      for (int k = 0; k < 4; k++) offer(0, make_mpls(60, 0, 0, (current_id + 3) % 4, 7000 + k));
      $display("tb_regs: port 0 in cycle %0d, %0d frames for cycle %0d", current_id, queued, target);
      wait_clocks(200);
      expect_counter(A_CNT_IFACE, 3, "late frames of interface 0 to port 0");
      expect_counter(A_CNT_IFACE + 8, 4, "early frames of interface 0 to port 0");
      expect_counter(A_CNT_IFACE + 16, 0, "over-budget frames of interface 0 to port 0");
      expect_counter(A_CNT_DROP + 20'(8 * 10), 3, "late drops on port 0");
      expect_counter(A_CNT_DROP + 20'(8 * 11), 4, "early drops on port 0");
      // Wait for the target cycle to pass
      wait_clocks(3 * 4000);
      drain(500);
      expect_counter(A_CNT_SENT, queued, "DetNet frames sent on port 0");
      expect_counter(A_CNT_SENT + 8, queued * 60, "DetNet bytes sent on port 0");
      for (int c = 0; c < 8; c++)
        expect_counter(A_CNT_PEAK + 20'(8 * c), c == target ? queued : 0, $sformatf("peak of cycle queue %0d", c));
      for (int c = 0; c < 8; c++)
        expect_counter(A_CNT_PEAK + 20'(8 * c), 0, $sformatf("peak of cycle queue %0d after its clearing read", c));
    end
    read_ok(A_IRQ_STATUS, status);
    check(status[3:0] == 0, $sformatf("resynchronization bits 0x%01h without a step", status[3:0]));
  endtask

  // Control port monitor: transfer clocks, held responses and closed readies
  bit axil_rules;
  longint aw_taken;
  longint w_taken;
  longint ar_taken;
  longint b_taken;
  longint r_taken;
  bit write_address_open;
  bit write_data_open;
  bit read_open;
  logic held_b;
  logic [1:0] held_bresp;
  logic held_r;
  logic [31:0] held_rdata;
  logic [1:0] held_rresp;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_address_open = 0;
      write_data_open = 0;
      read_open = 0;
      held_b = 0;
      held_r = 0;
    end else begin
      if (axil_rules) begin
        // A response held by the master stays, unchanged
        if (held_b)
          check(axil_bvalid && axil_bresp == held_bresp, $sformatf("write response changed while held: bvalid %0d bresp %0d",
                                                                   axil_bvalid, axil_bresp));
        if (held_r)
          check(axil_rvalid && axil_rdata == held_rdata && axil_rresp == held_rresp,
                $sformatf("read response changed while held: rvalid %0d rdata 0x%08h", axil_rvalid, axil_rdata));

        // Readies stay low while their access is open
        if (write_address_open) check(!axil_awready, $sformatf("awready high at clock %0d with a write open", clock));
        if (write_data_open) check(!axil_wready, $sformatf("wready high at clock %0d with a write open", clock));
        if (read_open) check(!axil_arready, $sformatf("arready high at clock %0d with a read open", clock));
      end
      held_b = axil_bvalid && !axil_bready;
      held_bresp = axil_bresp;
      held_r = axil_rvalid && !axil_rready;
      held_rdata = axil_rdata;
      held_rresp = axil_rresp;
      if (axil_awvalid && axil_awready) begin
        aw_taken = clock;
        write_address_open = 1;
      end
      if (axil_wvalid && axil_wready) begin
        w_taken = clock;
        write_data_open = 1;
      end
      if (axil_arvalid && axil_arready) begin
        ar_taken = clock;
        read_open = 1;
      end
      if (axil_bvalid && axil_bready) begin
        b_taken = clock;
        write_address_open = 0;
        write_data_open = 0;
      end
      if (axil_rvalid && axil_rready) begin
        r_taken = clock;
        read_open = 0;
      end
    end
  end

  // Single channel transfers, each starting and ending on a falling edge
  task automatic wait_bounded(longint start, string what);
    if (clock - start > ACCESS_TIMEOUT) begin
      $display("TEST FAILED %s got no handshake", what);
      $fatal(1, "%s got no handshake in %0d clocks", what, ACCESS_TIMEOUT);
    end
  endtask

  task automatic send_address(bit [19:0] addr);
    longint start = clock;
    axil_awvalid = 1;
    axil_awaddr = addr;
    do begin
      @(posedge clk);
      wait_bounded(start, "write address");
    end while (!axil_awready);
    @(negedge clk);
    axil_awvalid = 0;
  endtask

  task automatic send_data(bit [31:0] data);
    longint start = clock;
    axil_wvalid = 1;
    axil_wdata = data;
    axil_wstrb = 4'hF;
    do begin
      @(posedge clk);
      wait_bounded(start, "write data");
    end while (!axil_wready);
    @(negedge clk);
    axil_wvalid = 0;
  endtask

  task automatic send_read_address(bit [19:0] addr);
    longint start = clock;
    axil_arvalid = 1;
    axil_araddr = addr;
    do begin
      @(posedge clk);
      wait_bounded(start, "read address");
    end while (!axil_arready);
    @(negedge clk);
    axil_arvalid = 0;
  endtask

  task automatic take_write_response(output bit [1:0] resp);
    longint start = clock;
    axil_bready = 1;
    do begin
      @(posedge clk);
      wait_bounded(start, "write response");
    end while (!axil_bvalid);
    resp = axil_bresp;
    @(negedge clk);
    axil_bready = 0;
  endtask

  task automatic take_read_response(output bit [31:0] data, output bit [1:0] resp);
    longint start = clock;
    axil_rready = 1;
    do begin
      @(posedge clk);
      wait_bounded(start, "read response");
    end while (!axil_rvalid);
    data = axil_rdata;
    resp = axil_rresp;
    @(negedge clk);
    axil_rready = 0;
  endtask

  // Wait with ready low until a response is offered
  task automatic wait_offered(bit read, string what);
    longint start = clock;
    do begin
      @(posedge clk);
      wait_bounded(start, what);
    end while (!(read ? axil_rvalid : axil_bvalid));
    @(negedge clk);
  endtask

  // Test 5: control port handshakes
  task automatic test_handshakes();
    bit [31:0] value;
    bit [1:0] resp;
    wait_init();
    axil_rules = 1;

    // Data before address: the write answers 3 clocks after its address
    $display("tb_regs: write data before its address, clock %0d", clock);
    @(negedge clk);
    send_data(32'h0000_1111);
    repeat (4) @(negedge clk);
    send_address(A_SHARED_CELLS);
    take_write_response(resp);
    check(resp == OKAY && w_taken < aw_taken && b_taken - aw_taken == LAT_REG_WRITE,
          $sformatf("data taken at %0d, address at %0d, response %0d at %0d", w_taken, aw_taken, resp, b_taken));
    expect_reg(A_SHARED_CELLS, '1, 32'h1111, "SHARED_CELLS after a write with its data first");

    // Address before data: the write answers 3 clocks after its data
    $display("tb_regs: write address before its data, clock %0d", clock);
    send_address(A_SHARED_CELLS);
    repeat (4) @(negedge clk);
    send_data(32'h0000_2222);
    take_write_response(resp);
    check(resp == OKAY && aw_taken < w_taken && b_taken - w_taken == LAT_REG_WRITE,
          $sformatf("address taken at %0d, data at %0d, response %0d at %0d", aw_taken, w_taken, resp, b_taken));
    expect_reg(A_SHARED_CELLS, '1, 32'h2222, "SHARED_CELLS after a write with its address first");

    // A half write lets a read go first, which sees the old value
    $display("tb_regs: read while a write waits for its data, clock %0d", clock);
    send_address(A_SHARED_CELLS);
    send_read_address(A_SHARED_CELLS);
    take_read_response(value, resp);
    check(resp == OKAY && value == 32'h2222 && r_taken - ar_taken == LAT_REG_READ,
          $sformatf("read beside a half write answered %0d with 0x%08h after %0d clocks", resp, value,
                    r_taken - ar_taken));
    send_data(32'h0000_3333);
    take_write_response(resp);
    check(resp == OKAY, "write completed after a read answered an error");
    expect_reg(A_SHARED_CELLS, '1, 32'h3333, "SHARED_CELLS after the completed write");

    // Held write responses, OKAY and SLVERR, keep the next write out
    for (int k = 0; k < 2; k++) begin
      bit [19:0] addr = k == 0 ? A_SHARED_CELLS : 20'h000FC;
      longint held_taken;
      $display("tb_regs: write response to 0x%05h held, clock %0d", addr, clock);
      fork
        send_address(addr);
        send_data(32'h0000_4444 + k);
      join
      wait_offered(0, "held write response");
      check(axil_bresp == (k == 0 ? OKAY : SLVERR), $sformatf("held write to 0x%05h answers %0d", addr, axil_bresp));
      held_taken = aw_taken;
      axil_awvalid = 1;
      axil_awaddr = A_SHARED_CELLS;
      axil_wvalid = 1;
      axil_wdata = 32'h0000_5555 + k;
      repeat (12) @(negedge clk);
      check(aw_taken == held_taken && axil_bvalid, "next write taken while a response was held");
      take_write_response(resp);
      check(resp == (k == 0 ? OKAY : SLVERR), $sformatf("held write response changed to %0d", resp));
      fork
        send_address(A_SHARED_CELLS);
        send_data(32'h0000_5555 + k);
      join
      check(aw_taken > b_taken && w_taken > b_taken, $sformatf(
            "next write taken at %0d and %0d, the held response at %0d", aw_taken, w_taken, b_taken));
      take_write_response(resp);
      check(resp == OKAY, "write behind a held response answered an error");
      expect_reg(A_SHARED_CELLS, '1, 32'h5555 + k, "SHARED_CELLS from the write behind a held response");
    end

    // Held read responses, OKAY and SLVERR, keep the next read out
    for (int k = 0; k < 2; k++) begin
      bit [19:0] addr = k == 0 ? A_ID : 20'h000FC;
      longint held_taken;
      $display("tb_regs: read response of 0x%05h held, clock %0d", addr, clock);
      send_read_address(addr);
      wait_offered(1, "held read response");
      check(axil_rresp == (k == 0 ? OKAY : SLVERR) && axil_rdata == (k == 0 ? 32'h4754_4346 : 32'h0),
            $sformatf("held read of 0x%05h answers %0d with 0x%08h", addr, axil_rresp, axil_rdata));
      held_taken = ar_taken;
      axil_arvalid = 1;
      axil_araddr = A_SHARED_CELLS;
      repeat (12) @(negedge clk);
      check(ar_taken == held_taken && axil_rvalid, "next read taken while a read response was held");
      take_read_response(value, resp);
      check(resp == (k == 0 ? OKAY : SLVERR), $sformatf("held read response changed to %0d", resp));
      send_read_address(A_SHARED_CELLS);
      check(ar_taken > r_taken, $sformatf("next read taken at %0d, the held response at %0d", ar_taken, r_taken));
      take_read_response(value, resp);
      check(resp == OKAY && value == 32'h5556, $sformatf("read behind a held response answered %0d with 0x%08h",
                                                          resp, value));
    end

    // A whole write and a read together: the write first, and the read sees it
    $display("tb_regs: write and read together, clock %0d", clock);
    for (int k = 0; k < 2; k++) begin
      bit [19:0] addr = k == 0 ? A_ALPHA : A_CNT_SENT;
      bit [1:0] wresp;
      bit [1:0] rresp;
      bit [31:0] rdata;
      int wlat;
      int rlat;
      fork
        axil_write_full(addr, 32'h1234_5678, 4'hF, 0, wresp, wlat);
        axil_read_full(addr, 0, rdata, rresp, rlat);
      join
      check(wresp == OKAY && rresp == OKAY && last_r_clock > last_b_clock,
            $sformatf("write and read of 0x%05h: responses %0d and %0d, at clocks %0d and %0d", addr, wresp, rresp,
                      last_b_clock, last_r_clock));
      check(rdata == (k == 0 ? 32'h1234_5678 : 32'h0), $sformatf("read beside a write of 0x%05h returns 0x%08h", addr,
                                                                 rdata));
    end
    axil_rules = 0;
  endtask

  // Drops expected per port and reason, from what the testbench sent
  longint expected_drops[4][22];

  task automatic offer_counted(int pipe, tb_frame frame, int reason);
    offer(pipe, frame);
    if (reason != 0) expected_drops[frame.port][reason]++;
  endtask

  function automatic tb_frame make_pe(int length, int port, int iface, int flow, int mark);
    tb_frame frame = make_mpls(length, port, iface, 0, mark);
    frame.tuser = {4'd9, 10'(flow), 6'(iface), 2'(port)};
    return frame;
  endfunction

  // Wait for the middle of a 10 us cycle and return the transmit cycle of a port
  task automatic mid_cycle(int port, output int cycle);
    bit [31:0] word;
    longint start = clock;
    while (!((ptp_ns % 10000) > 1000 && (ptp_ns % 10000) < 3000) && clock - start < 10000) @(posedge clk);
    read_ok(A_SWAP + 20'(32'h20 * port + 8), word);
    cycle = int'(word[6:4]);
  endtask

  // Test 6: drop reasons and interface counters from traffic
  task automatic test_drops();
    int cycle;
    longint value;
    wait_init();
    setup_ports(4, 10000, 0, 3);
    clear_traffic_counts();
    foreach (expected_drops[p, r]) expected_drops[p][r] = 0;
    for (int b = 0; b < 2; b++) begin
      write_entry(b, 1, 1, 32'h3FFF_0001, 32'h00FF_FFFF);
      write_entry(b, 3, 3, 32'h0064_0001, 32'h0000_0096);
      write_entry(b, 5, 2, 32'h3FFF_0001, 32'h00FF_FFFF);
      write_ok(port_reg(2, b, 'h00C), 32'h0201_0201);
    end
    drive_enable = 1;

    // Parser drops and wrong pipe on pipe 1
    $display("tb_regs: parser and wrong-pipe drops, clock %0d", clock);
    for (int k = 0; k < 3; k++) begin
      tb_frame frame = make_frame(200, 1, 1, k, 0, 100 + k);
      frame.bad_keep = 1;
      offer_counted(1, frame, 3);
    end
    for (int k = 0; k < 2; k++) offer_counted(1, make_frame(9300, 1, 1, 2, 0, 110 + k), 2);
    for (int k = 0; k < 2; k++) offer_counted(1, make_frame(9212, 1, 1, 3, 0, 120 + k), 0);
    for (int k = 0; k < 3; k++) offer_counted(1, make_frame(100, 1, 1, 8, 0, 130 + k), 5);
    for (int k = 0; k < 4; k++) offer_counted(1, make_mpls(100, 1, 1, 5 + k % 3, 140 + k), 5);
    for (int k = 0; k < 5; k++) offer_counted(1, make_frame(100, 1, 0, k, 0, 150 + k), 14);
    for (int k = 0; k < 3; k++) offer_counted(1, make_frame(80, 1, 1, 13, 0, 160 + k), 4);

    // Disabled interface, and regulator drops of PE frames
    for (int k = 0; k < 4; k++) offer_counted(2, make_mpls(100, 2, 2, k, 200 + k), 13);
    for (int k = 0; k < 3; k++) offer_counted(0, make_pe(100, 1, 0, 3, 300 + k), 9);
    for (int i = 0; i < 4; i++) begin
      offer_counted(i, make_frame(100, 2, i, 10 + i, 0, 320 + i), 4);
      offer_counted(i, make_pe(100, 1, i, 7, 330 + i), 9);
    end
    for (int k = 0; k < 2; k++) offer_counted(0, make_pe(100, 0, 0, 3, 310 + k), 8);
    drain(2000);

    // Budget of interface 3 to port 3: two 60-byte frames fit in 150 bytes
    $display("tb_regs: interface budget, clock %0d", clock);
    mid_cycle(3, cycle);
    for (int k = 0; k < 4; k++) offer_counted(3, make_mpls(60, 3, 3, (cycle + 2) % 4, 400 + k), k < 2 ? 0 : 12);
    wait_clocks(3 * 4000);
    drain(500);

    // Late frames of interface 5 on pipe 1, then on pipe 2 after a rebinding
    $display("tb_regs: interface counters across pipes, clock %0d", clock);
    write_ok(A_IFACE_PIPE, 32'h0000_04E4);
    mid_cycle(2, cycle);
    for (int k = 0; k < 3; k++) offer_counted(1, make_mpls(80, 2, 5, cycle, 500 + k), 10);
    drain(300);
    write_ok(A_IFACE_PIPE, 32'h0000_08E4);
    mid_cycle(2, cycle);
    for (int k = 0; k < 2; k++) offer_counted(2, make_mpls(80, 2, 5, cycle, 510 + k), 10);
    offer_counted(1, make_mpls(80, 2, 5, cycle, 520), 14);
    drain(300);
    write_ok(A_IFACE_PIPE, 32'h0000_00E4);

    // Admission: reserve, pool and class threshold
    $display("tb_regs: admission drops, clock %0d", clock);
    write_ok(A_RESERVE_CELLS + 20'h4, 0);
    for (int k = 0; k < 3; k++) offer_counted(1, make_mpls(100, 1, 1, k, 600 + k), 15);
    drain(300);
    write_ok(A_RESERVE_CELLS + 20'h4, 2000);
    write_ok(A_SHARED_CELLS, 0);
    for (int k = 0; k < 4; k++) offer_counted(0, make_frame(100, 0, 0, k, 0, 700 + k), 16);
    drain(300);
    write_ok(A_SHARED_CELLS, 64);
    write_ok(A_ALPHA, 32'h8888_8880);
    for (int k = 0; k < 3; k++) offer_counted(0, make_frame(1000, 0, 0, 0, 0, 800 + k), 17);
    drain(300);
    write_ok(A_SHARED_CELLS, 6000);
    write_ok(A_ALPHA, 32'h8888_8888);

    // Every drop counter, and the sent counters
    $display("tb_regs: reading every drop counter, clock %0d", clock);
    for (int p = 0; p < 4; p++)
      for (int r = 1; r < 22; r++)
        expect_counter(A_CNT_DROP + 20'(32'h100 * p + 8 * r), expected_drops[p][r],
                       $sformatf("drops of port %0d for reason %0d", p, r));
    expect_counter(A_CNT_IFACE + 20'(32'h80 * 3 + 32'h20 * 3 + 16), 2, "over-budget frames of interface 3 to port 3");
    expect_counter(A_CNT_IFACE + 20'(32'h80 * 5 + 32'h20 * 2), 5, "late frames of interface 5 to port 2, two pipes");
    expect_counter(A_CNT_IFACE + 20'(32'h80 * 5 + 32'h20 * 2 + 8), 0, "early frames of interface 5 to port 2");
    expect_counter(A_CNT_SENT + 20'(32'h40 * 1 + 32'h20), 2, "best-effort frames sent on port 1");
    expect_counter(A_CNT_SENT + 20'(32'h40 * 1 + 32'h28), 2 * 9212, "best-effort bytes sent on port 1");
    expect_counter(A_CNT_SENT + 20'(32'h40 * 3), 2, "DetNet frames sent on port 3");
    for (int p = 0; p < 4; p++) begin
      read64(A_CNT_SENT + 20'(32'h40 * p), value);
      check(egress_count[p] == value + (p == 1 ? 2 : 0) && egress_aborts[p] == 0,
            $sformatf("port %0d: %0d frames and %0d aborts at the MAC, %0d DetNet frames counted", p, egress_count[p],
                      egress_aborts[p], value));
    end
  endtask

  // Error status, health and occupancy
  localparam bit [19:0] A_ERROR_STATUS = 20'h00200;
  localparam bit [19:0] A_ERROR_MASK = 20'h00204;
  localparam bit [19:0] A_HEALTH = 20'h00208;
  localparam bit [19:0] A_FREE_CELLS = 20'h00210;
  localparam bit [19:0] A_RESERVE_USED = 20'h00220;
  localparam bit [19:0] A_RECLAIM_USED = 20'h00230;
  localparam bit [19:0] A_SHARED_USED = 20'h00240;
  localparam bit [19:0] A_IN_FLIGHT = 20'h00244;
  localparam bit [19:0] A_BLOCKS_USED = 20'h00248;
  localparam bit [19:0] A_GROUP_FLOOR = 20'h0024C;
  localparam bit [19:0] A_CLASS_USED = 20'h00280;
  localparam bit [19:0] A_CNT_LOST_DESCRIPTOR = 20'h80560;
  localparam bit [19:0] A_CNT_BLOCK_OVERRUN = 20'h80568;
  localparam bit [19:0] A_CNT_PAIRING = 20'h80570;
  localparam int BLOCKS_AFTER_RESET = 72;

  function automatic int group_cells();
`ifdef GT_LAYOUT_BUILD
    return 256;
`else
    return 4096;
`endif
  endfunction

  // Group floor from the settings and the reserve accounts
  function automatic int group_floor(int reserve[4], int shared_cells, int reserve_used[4]);
    int unused = 0;
    int total = 0;
    int headroom;
    for (int p = 0; p < 4; p++) begin
      unused += reserve[p] > reserve_used[p] ? reserve[p] - reserve_used[p] : 0;
      total += reserve[p];
    end
    headroom = 4 * group_cells() - total - shared_cells;
    if (headroom < 0) headroom = 0;
    return (unused + headroom) / 4;
  endfunction

  // Occupancy registers against expected accounts; free cells by their sum
  task automatic expect_occupancy(int reserve_used[4], int shared_used, int class_used[4][8], int reserve[4],
                                  int shared_cells, string when);
    bit [31:0] value;
    int free_sum = 0;
    for (int g = 0; g < 4; g++) begin
      read_ok(A_FREE_CELLS + 20'(4 * g), value);
      check(value <= group_cells(), $sformatf("%s: FREE_CELLS[%0d] reads %0d", when, g, value));
      free_sum += int'(value);
    end
    check(free_sum == 4 * group_cells() - shared_used - reserve_used[0] - reserve_used[1] - reserve_used[2] -
          reserve_used[3], $sformatf("%s: free cells sum to %0d", when, free_sum));
    for (int p = 0; p < 4; p++) begin
      expect_reg(A_RESERVE_USED + 20'(4 * p), '1, 32'(reserve_used[p]), $sformatf("%s: RESERVE_USED[%0d]", when, p));
      expect_reg(A_RECLAIM_USED + 20'(4 * p), '1, 0, $sformatf("%s: RECLAIM_USED[%0d]", when, p));
      for (int c = 0; c < 8; c++)
        expect_reg(A_CLASS_USED + 20'(32'h20 * p + 4 * c), '1, 32'(class_used[p][c]),
                   $sformatf("%s: CLASS_USED[%0d][%0d]", when, p, c));
    end
    expect_reg(A_SHARED_USED, '1, 32'(shared_used), {when, ": SHARED_USED"});
    expect_reg(A_IN_FLIGHT, '1, 0, {when, ": IN_FLIGHT"});
    expect_reg(A_GROUP_FLOOR, 32'hFFFF, 32'(group_floor(reserve, shared_cells, reserve_used)), {when, ": GROUP_FLOOR"});
    expect_reg(A_HEALTH, '1, 0, {when, ": HEALTH"});
  endtask

  // Test 7: occupancy registers at reset and at quiet points of known traffic
  task automatic test_occupancy();
    longint sent_before[4];
    int reserve[4] = '{0, 0, 0, 0};
    int reserve_used[4] = '{0, 0, 0, 0};
    int class_used[4][8];
    int cycle;
    bit [31:0] value;
    bit [31:0] shared_used;
    bit [31:0] class_three;
    int free_sum;
    foreach (class_used[p, c]) class_used[p][c] = 0;
    wait_init();

    // Reset values, and writes that change nothing
    $display("tb_regs: occupancy after initialization, clock %0d", clock);
    for (int g = 0; g < 4; g++)
      expect_reg(A_FREE_CELLS + 20'(4 * g), '1, 32'(group_cells()), $sformatf("FREE_CELLS[%0d] after reset", g));
    expect_reg(A_BLOCKS_USED, '1, BLOCKS_AFTER_RESET, "BLOCKS_USED after reset");
    expect_occupancy(reserve_used, 0, class_used, reserve, 0, "after reset");
    for (bit [19:0] a = A_ERROR_STATUS + 8; a < A_CLASS_USED + 20'h80; a += 4) begin
      bit [1:0] resp;
      int latency;
      bit listed = a == A_HEALTH || (a >= A_FREE_CELLS && a < A_FREE_CELLS + 16) ||
          (a >= A_RESERVE_USED && a <= A_GROUP_FLOOR) || a >= A_CLASS_USED;
      axil_write_full(a, 32'hFFFF_FFFF, 4'hF, 0, resp, latency);
      check(resp == (listed ? OKAY : SLVERR), $sformatf("write to 0x%05h answered %0d", a, resp));
      axil_read_full(a, 0, value, resp, latency);
      check(resp == (listed ? OKAY : SLVERR) && (listed || value == 0),
            $sformatf("read of 0x%05h answered %0d with 0x%08h", a, resp, value));
      check(!listed || latency == LAT_REG_READ, $sformatf("read of 0x%05h took %0d clocks", a, latency));
    end
    expect_occupancy(reserve_used, 0, class_used, reserve, 0, "after writes to read-only registers");

    // Settings alone move the group floor
    setup_ports(4, 10000, 0, 3);
    reserve = '{2000, 2000, 2000, 2000};
    expect_occupancy(reserve_used, 0, class_used, reserve, 6000, "after the settings");
    for (int b = 0; b < 2; b++) write_entry(b, 0, 2, 32'h3FFF_0001, 32'h00FF_FFFF);
    clear_traffic_counts();
    drive_enable = 1;

    // DetNet frames of one beat, one cell each, wait in their cycle queue
    $display("tb_regs: DetNet frames held for a later cycle, clock %0d", clock);
    mid_cycle(2, cycle);
    for (int k = 0; k < 30; k++) offer(0, make_mpls(64, 2, 0, (cycle + 3) % 4, 900 + k));
    wait_clocks(300);
    reserve_used[2] = 30;
    check(egress_count[2] == 0, "DetNet frames left before their cycle");
    expect_occupancy(reserve_used, 0, class_used, reserve, 6000, "30 frames queued on port 2");
    read_ok(A_BLOCKS_USED, value);
    // Full blocks of eight descriptors are chained ahead of the queue's own tail block
    check(value == BLOCKS_AFTER_RESET + 30 / 8, $sformatf("BLOCKS_USED reads %0d with 30 frames queued, expected %0d",
                                                        value, BLOCKS_AFTER_RESET + 30 / 8));
    wait_clocks(3 * 4000);
    drain(500);
    reserve_used[2] = 0;
    check(egress_count[2] == 30, $sformatf("%0d of 30 DetNet frames left", egress_count[2]));
    expect_occupancy(reserve_used, 0, class_used, reserve, 6000, "after the DetNet frames left");
    expect_reg(A_BLOCKS_USED, '1, BLOCKS_AFTER_RESET, "BLOCKS_USED after the DetNet frames left");

    // Best effort behind a stalled MAC, then released
    $display("tb_regs: best effort behind a stalled MAC, clock %0d", clock);
    @(negedge clk);
    m_tready[1] = 0;
    for (int k = 0; k < 200; k++) offer(1, make_frame(60, 1, 1, 3, 0, 2000 + k));
    wait_clocks(300);
    read_ok(A_SHARED_USED, shared_used);
    read_ok(A_CLASS_USED + 20'h2C, class_three);
    free_sum = 0;
    for (int g = 0; g < 4; g++) begin
      read_ok(A_FREE_CELLS + 20'(4 * g), value);
      free_sum += int'(value);
    end
    $display("tb_regs: %0d cells charged to class 3 of port 1 with the MAC stalled", shared_used);
    check(shared_used == class_three && shared_used > 0 && shared_used <= 200,
          $sformatf("SHARED_USED %0d and CLASS_USED[1][3] %0d with 200 one-cell frames held", shared_used, class_three));
    check(free_sum + int'(shared_used) == 4 * group_cells(), $sformatf("free cells %0d and shared %0d", free_sum,
                                                                      shared_used));
    expect_reg(A_IN_FLIGHT, '1, 0, "IN_FLIGHT with the MAC stalled");
    expect_reg(A_GROUP_FLOOR, 32'hFFFF, 32'(group_floor(reserve, 6000, reserve_used)), "GROUP_FLOOR, MAC stalled");
    @(negedge clk);
    m_tready[1] = 1;
    drain(500);
    check(egress_count[1] == 200, $sformatf("%0d of 200 best-effort frames left", egress_count[1]));
    expect_occupancy(reserve_used, 0, class_used, reserve, 6000, "after the best-effort frames left");

    // Fill the whole buffer with best effort behind four stalled MACs
    $display("tb_regs: buffer filled behind stalled MACs, clock %0d", clock);
    for (int p = 0; p < 4; p++) write_ok(A_RESERVE_CELLS + 20'(4 * p), 0);
    write_ok(A_SHARED_CELLS, 32'(4 * group_cells()));
    write_ok(A_ALPHA, 32'h9999_9999);
    reserve = '{0, 0, 0, 0};
    clear_traffic_counts();
    for (int p = 0; p < 4; p++) read64(A_CNT_SENT + 20'(32'h40 * p + 32'h20), sent_before[p]);
    @(negedge clk);
    for (int p = 0; p < 4; p++) m_tready[p] = 0;
    pause_percent = 5;
    for (int i = 0; i < 4; i++)
      for (int k = 0; k < 8 * group_cells() / 40; k++) offer(i, make_frame(1500, (i + k) % 4, i, k % 8, 0, 3000 + k));
    begin
      int stalled = 0;
      longint start = clock;
      // Stop when every frame is in or pipe 0 has stalled for 2,000 clocks
      while (stalled < 2000 && pipes_busy() && clock - start < 200000) begin
        @(posedge clk);
        if (s_tvalid[0] && !s_tready[0]) stalled++;
        else stalled = 0;
      end
      $display("tb_regs: %0d frames in, pipe 0 stalled for the last %0d clocks", frames_in[0] + frames_in[1] +
               frames_in[2] + frames_in[3], stalled);
      wait_clocks(100);
    end
    read_ok(A_SHARED_USED, shared_used);
    free_sum = 0;
    for (int g = 0; g < 4; g++) begin
      read_ok(A_FREE_CELLS + 20'(4 * g), value);
      free_sum += int'(value);
    end
    read_ok(A_IN_FLIGHT, value);
    $display("tb_regs: buffer full with %0d cells charged, %0d free and %0d in flight", shared_used, free_sum,
             int'(value));
    check(free_sum + int'(shared_used) + int'(value) == 4 * group_cells() && shared_used <= 4 * group_cells(),
          $sformatf("full buffer: %0d free, %0d charged and %0d in flight", free_sum, shared_used, int'(value)));
    begin
      int class_sum = 0;
      for (int k = 0; k < 32; k++) begin
        read_ok(A_CLASS_USED + 20'(4 * k), value);
        class_sum += int'(value);
      end
      check(class_sum == int'(shared_used), $sformatf("class accounts sum to %0d, shared pool %0d", class_sum,
                                                      shared_used));
    end
    pause_percent = 0;
    @(negedge clk);
    for (int p = 0; p < 4; p++) m_tready[p] = 1;
    drain(3000);
    for (int p = 0; p < 4; p++) begin
      longint pool_full;
      longint threshold;
      read64(A_CNT_DROP + 20'(32'h100 * p + 8 * 16), pool_full);
      read64(A_CNT_DROP + 20'(32'h100 * p + 8 * 17), threshold);
      check(egress_count[p] + pool_full + threshold == frames_in_to_port[p] && egress_aborts[p] == 0,
            $sformatf("port %0d: %0d frames in, %0d left, %0d aborted, %0d pool full, %0d over threshold", p,
                      frames_in_to_port[p], egress_count[p], egress_aborts[p], pool_full, threshold));
      expect_counter(A_CNT_SENT + 20'(32'h40 * p + 32'h20), sent_before[p] + egress_count[p],
                     $sformatf("best-effort frames sent on port %0d after the full buffer", p));
    end
    expect_occupancy(reserve_used, 0, class_used, reserve, 4 * group_cells(), "after the full buffer drained");
  endtask

  // Frames of one cycle queue through the descriptor blocks, the injection armed once the cached
  // blocks are written so that it lands in the first block read back from the RAM
  localparam int CACHED_FRAMES = 32;
  localparam int INJECTED_FRAMES = 8;
  localparam int BLOCK_FRAMES = CACHED_FRAMES + INJECTED_FRAMES;

  task automatic send_block_frames(bit [31:0] inject, int mark, output int cycle);
    longint start;
    mid_cycle(0, cycle);
    for (int k = 0; k < CACHED_FRAMES; k++) offer(0, make_mpls(64, 0, 0, (cycle + 2) % 4, mark + k));
    start = clock;
    while (pipes_busy() && clock - start < 2000) @(posedge clk);
    check(!pipes_busy(), "frames of the cached blocks still waiting to be sent in");
    wait_clocks(100);
    write_ok(A_INJECT, inject);
    for (int k = CACHED_FRAMES; k < BLOCK_FRAMES; k++)
      offer(0, make_mpls(64, 0, 0, (cycle + 2) % 4, mark + k));
    wait_clocks(3 * 4000);
    drain(500);
  endtask

  // Test 8: error causes, their mask, counters and health
  task automatic test_errors();
    bit [31:0] value;
    int cycle;
    wait_init();

    // Reset values
    expect_reg(A_ERROR_STATUS, '1, 0, "ERROR_STATUS after reset");
    expect_reg(A_ERROR_MASK, '1, 32'hF, "ERROR_MASK after reset");
    expect_reg(A_HEALTH, '1, 0, "HEALTH after reset");
    expect_counter(A_CNT_LOST_DESCRIPTOR, 0, "lost descriptors after reset");
    expect_counter(A_CNT_BLOCK_OVERRUN, 0, "block overruns after reset");
    expect_counter(A_CNT_PAIRING, 0, "pairing errors after reset");
    write_ok(A_ERROR_MASK, 32'hFFFF_FFFF);
    expect_reg(A_ERROR_MASK, '1, 32'hF, "ERROR_MASK writable bits");
    write_ok(A_ERROR_STATUS, 32'hFFFF_FFFF);
    expect_reg(A_ERROR_STATUS, '1, 0, "ERROR_STATUS after writing ones");
    write_ok(A_IRQ_STATUS, IRQ_ALL);
    write_ok(A_IRQ_MASK, 32'h0);
    check_irq_level("every interrupt unmasked and clear");

    // Injected reporting events, masked at first
    $display("tb_regs: injected error reports, clock %0d", clock);
    for (int round = 1; round <= 3; round++) begin
      write_ok(A_INJECT, round == 2 ? 32'h1B : 32'h0B);
      expect_reg(A_INJECT, '1, round == 2 ? 32'h1A : 32'h0A, "INJECT after go with code 5");
      expect_reg(A_ERROR_STATUS, '1, 32'hB, "ERROR_STATUS after the injected reports");
      expect_reg(A_HEALTH, '1, 0, "HEALTH after the injected reports");
      expect_reg(A_IRQ_STATUS, '1, 0, "IRQ_STATUS after the injected reports");
      expect_counter(A_CNT_LOST_DESCRIPTOR, round, "lost descriptors");
      expect_counter(A_CNT_BLOCK_OVERRUN, round, "block overruns");
      expect_counter(A_CNT_PAIRING, round, "pairing errors");
      check(irq == 0, "irq high with every error cause masked");
      if (round == 1) begin
        write_irq_step(A_ERROR_MASK, 32'hE, 0, 1, "unmask error bit 0");
        write_irq_step(A_ERROR_STATUS, 32'h1, 1, 0, "clear error bit 0");
        expect_reg(A_ERROR_STATUS, '1, 32'hA, "ERROR_STATUS after clearing bit 0");
        write_irq_step(A_ERROR_MASK, 32'h0, 0, 1, "unmask every error bit");
        write_irq_step(A_ERROR_STATUS, 32'h4, 1, 1, "write 1 to clear bit 2");
        write_irq_step(A_ERROR_STATUS, 32'h2, 1, 1, "clear bit 1 with bit 3 set");
        write_irq_step(A_ERROR_MASK, 32'h8, 1, 0, "mask bit 3");
        write_irq_step(A_ERROR_MASK, 32'h0, 0, 1, "unmask bit 3");
        write_irq_step(A_ERROR_STATUS, 32'h8, 1, 0, "clear bit 3");
      end else begin
        write_irq_step(A_ERROR_MASK, 32'h0, 0, 1, "unmask every error bit");
        write_irq_step(A_ERROR_STATUS, 32'hB, 1, 0, "clear every error bit");
      end
      expect_reg(A_ERROR_STATUS, '1, 0, "ERROR_STATUS after the clears");
      write_ok(A_ERROR_MASK, 32'hF);
    end

    // Both status registers drive irq
    write_ok(A_ERROR_MASK, 32'h0);
    write_ok(A_INJECT, 32'h0B);
    write_irq_step(A_INJECT, 32'h0, 1, 1, "INJECT write with the error bits set");
    write_ok(A_IRQ_MASK, 32'h0);
    setup_ports(4, 10000, 0, 3);
    for (int b = 0; b < 2; b++) write_entry(b, 0, 0, 32'h3FFF_0001, 32'h00FF_FFFF);
    write_irq_step(A_ERROR_STATUS, 32'hB, 1, 0, "clear the error bits with no interrupt bit set");
    clear_traffic_counts();
    drive_enable = 1;

    // A single-bit error in a descriptor block is corrected
    $display("tb_regs: single-bit error in a descriptor block, clock %0d", clock);
    send_block_frames(32'h07, 1100, cycle);
    check(egress_count[0] == BLOCK_FRAMES && egress_aborts[0] == 0,
          $sformatf("%0d of %0d frames left, %0d aborted, after a single-bit block error", egress_count[0],
                    BLOCK_FRAMES, egress_aborts[0]));
    for (int k = 0; k < egress_frames[0].size(); k++) begin
      tb_frame frame = egress_frames[0][k];
      check(frame.data.size() == 64 && {frame.data[8], frame.data[9], frame.data[10], frame.data[11]} == 32'(1100 + k),
            $sformatf("frame %0d after a single-bit block error is out of order or changed", k));
    end
    expect_reg(A_IRQ_STATUS, '1, 32'h100, "IRQ_STATUS after a corrected block error");
    expect_counter(A_CNT_ECC_CORRECTED, 1, "corrected errors after a block error");
    expect_reg(A_ERROR_STATUS, '1, 0, "ERROR_STATUS after a corrected block error");
    expect_reg(A_HEALTH, '1, 0, "HEALTH after a corrected block error");
    write_irq_step(A_IRQ_STATUS, 32'h100, 1, 0, "clear the corrected-error bit");

    // A double-bit error in a descriptor block stops the queue manager
    $display("tb_regs: double-bit error in a descriptor block, clock %0d", clock);
    clear_traffic_counts();
    send_block_frames(32'h17, 1200, cycle);
    read_ok(A_ERROR_STATUS, value);
    check(value == 32'h4, $sformatf("ERROR_STATUS 0x%01h after a double-bit block error", value));
    read_ok(A_IRQ_STATUS, value);
    check(value == 32'h400, $sformatf("IRQ_STATUS 0x%03h after a double-bit block error", value));
    expect_reg(A_HEALTH, '1, 32'h1, "HEALTH after a double-bit block error");
    expect_counter(A_CNT_ECC_FATAL, 1, "pointer errors after a double-bit block error");
    check(irq == 1, "irq low after a double-bit block error");
    $display("tb_regs: %0d of %0d frames left after a double-bit block error", egress_count[0], BLOCK_FRAMES);
    check(egress_count[0] >= CACHED_FRAMES,
          $sformatf("%0d frames left, expected at least the %0d of the cached blocks", egress_count[0],
                    CACHED_FRAMES));
    for (int k = 0; k < CACHED_FRAMES && k < egress_frames[0].size(); k++) begin
      tb_frame frame = egress_frames[0][k];
      check({frame.data[8], frame.data[9], frame.data[10], frame.data[11]} == 32'(1200 + k),
            $sformatf("frame %0d ahead of the bad block is out of order", k));
    end
    write_irq_step(A_ERROR_STATUS, 32'h4, 1, 1, "clear error bit 2 with interrupt bit 10 set");
    expect_reg(A_HEALTH, '1, 32'h1, "HEALTH after clearing the error bit");

    // Reset clears the health and the counters
    reset_dut(8);
    wait_init();
    expect_reg(A_ERROR_STATUS, '1, 0, "ERROR_STATUS after reset");
    expect_reg(A_ERROR_MASK, '1, 32'hF, "ERROR_MASK after reset");
    expect_reg(A_HEALTH, '1, 0, "HEALTH after reset");
    expect_counter(A_CNT_ECC_FATAL, 0, "pointer errors after reset");
    expect_counter(A_CNT_LOST_DESCRIPTOR, 0, "lost descriptors after reset");
    expect_counter(A_CNT_BLOCK_OVERRUN, 0, "block overruns after reset");
    expect_counter(A_CNT_PAIRING, 0, "pairing errors after reset");
    check(irq == 0, "irq after reset");
  endtask

  // Frames of one cycle queue, the injection written once the first `ahead` frames are in
  task automatic send_queue_frames(bit [31:0] inject, int ahead, int total, int mark, output int cycle);
    longint start;
    mid_cycle(0, cycle);
    if (ahead == 0) write_ok(A_INJECT, inject);
    for (int k = 0; k < ahead; k++) offer(0, make_mpls(64, 0, 0, (cycle + 2) % 4, mark + k));
    if (ahead > 0) begin
      start = clock;
      while (pipes_busy() && clock - start < 2000) @(posedge clk);
      check(!pipes_busy(), "frames ahead of the injection still waiting to be sent in");
      wait_clocks(100);
      write_ok(A_INJECT, inject);
    end
    for (int k = ahead; k < total; k++) offer(0, make_mpls(64, 0, 0, (cycle + 2) % 4, mark + k));
    wait_clocks(3 * 4000);
    drain(500);
  endtask

  // Test 15: a single and a double error in a queue manager head RAM and write-back RAM, through
  // the corrected and pointer error counters, the error and interrupt causes and the health.
  // Head RAM: the second cached block of a cycle queue (frames 9 to 16), read from the head RAM
  // from frame 9 on. Write-back RAM: the first block, whose head RAM copy stays intact.
  localparam int QM_FRAMES = 16;

  task automatic test_qm_ecc();
    bit [31:0] codes[2] = '{32'h0D, 32'h0F};
    string names[2] = '{"head RAM", "write-back RAM"};
    bit [31:0] inject;
    bit [31:0] value;
    int cycle;
    int intact;
    for (int target = 0; target < 2; target++) begin
      for (int bits = 1; bits <= 2; bits++) begin
        $display("tb_regs: %0d-bit error in a queue manager %s, clock %0d", bits, names[target], clock);
        if (target + bits > 1) reset_dut(8);
        wait_init();
        setup_ports(4, 10000, 0, 3);
        for (int b = 0; b < 2; b++) write_entry(b, 0, 0, 32'h3FFF_0001, 32'h00FF_FFFF);
        write_ok(A_IRQ_STATUS, IRQ_ALL);
        write_ok(A_ERROR_STATUS, 32'hF);
        write_ok(A_IRQ_MASK, 32'h0);
        write_ok(A_ERROR_MASK, 32'h0);
        clear_traffic_counts();
        drive_enable = 1;
        inject = codes[target] | (bits == 2 ? 32'h10 : 32'h0);
        send_queue_frames(inject, target == 0 ? 8 : 0, QM_FRAMES, 1500 + 100 * (2 * target + bits), cycle);

        // Frames: all intact, except the first of the damaged head RAM block with two bits
        intact = (target == 0 && bits == 2) ? 8 : QM_FRAMES;
        check(egress_count[0] >= intact && egress_aborts[0] == 0, $sformatf(
              "%0d of %0d frames left, %0d aborted, after a %0d-bit %s error", egress_count[0], QM_FRAMES,
              egress_aborts[0], bits, names[target]));
        if (intact == QM_FRAMES)
          check(egress_count[0] == QM_FRAMES, $sformatf("%0d of %0d frames left after a %0d-bit %s error",
                                                        egress_count[0], QM_FRAMES, bits, names[target]));
        for (int k = 0; k < intact && k < egress_frames[0].size(); k++) begin
          tb_frame frame = egress_frames[0][k];
          check(frame.data.size() == 64 &&
                {frame.data[8], frame.data[9], frame.data[10], frame.data[11]} == 32'(1500 + 100 * (2 * target + bits) + k),
                $sformatf("frame %0d after a %0d-bit %s error is out of order or changed", k, bits, names[target]));
        end

        // Causes, counters and health
        read_ok(A_IRQ_STATUS, value);
        check(value[8] == (bits == 1) && value[10] == (bits == 2), $sformatf(
              "IRQ_STATUS 0x%03h after a %0d-bit %s error", value, bits, names[target]));
        expect_counter(A_CNT_ECC_CORRECTED, bits == 1 ? 1 : 0,
                       $sformatf("corrected errors after a %0d-bit %s error", bits, names[target]));
        expect_counter(A_CNT_ECC_FATAL, bits == 2 ? 1 : 0,
                       $sformatf("pointer errors after a %0d-bit %s error", bits, names[target]));
        expect_reg(A_ERROR_STATUS, '1, bits == 2 ? 32'h4 : 32'h0,
                   $sformatf("ERROR_STATUS after a %0d-bit %s error", bits, names[target]));
        expect_reg(A_HEALTH, '1, bits == 2 ? 32'h1 : 32'h0,
                   $sformatf("HEALTH after a %0d-bit %s error", bits, names[target]));
        check(irq == 1, $sformatf("irq low after a %0d-bit %s error", bits, names[target]));
      end
    end
  endtask

  // Test 11: health stays set from a double-bit descriptor-block error until reset
  task automatic test_health();
    int cycle;
    wait_init();
    expect_reg(A_HEALTH, '1, 0, "HEALTH after reset");

    // Send frames of one cycle queue through a block with a double-bit error
    setup_ports(4, 10000, 0, 3);
    for (int b = 0; b < 2; b++) write_entry(b, 0, 0, 32'h3FFF_0001, 32'h00FF_FFFF);
    clear_traffic_counts();
    drive_enable = 1;
    $display("tb_regs: double-bit error in a descriptor block, clock %0d", clock);
    send_block_frames(32'h17, 1300, cycle);
    expect_reg(A_HEALTH, '1, 32'h1, "HEALTH after a double-bit block error");

    // Clear the error cause, then check that only reset clears the health
    write_ok(A_ERROR_STATUS, 32'hF);
    wait_clocks(100);
    expect_reg(A_HEALTH, '1, 32'h1, "HEALTH after clearing the error cause");
    $display("tb_regs: reset after the error, clock %0d", clock);
    reset_dut(8);
    wait_init();
    expect_reg(A_HEALTH, '1, 0, "HEALTH after reset");
  endtask

  // Test 9: reset during initialization and with responses held
  task automatic test_reset_held();
    bit [31:0] value;
    bit [1:0] resp;
    check_reset_levels = 1;
    axil_rules = 1;

    // Reset in the middle of initialization, with a table write waiting for it
    $display("tb_regs: reset during initialization, clock %0d", clock);
    wait_clocks(300);
    expect_reg(A_INIT_STATUS, '1, 0, "INIT_STATUS 300 clocks after reset");
    @(negedge clk);
    axil_awvalid = 1;
    axil_awaddr = iface_entry(1, 7, 1) + 4;
    axil_wvalid = 1;
    axil_wdata = 32'h00AB_CDEF;
    axil_wstrb = 4'hF;
    axil_bready = 1;
    @(negedge clk);
    axil_awvalid = 0;
    axil_wvalid = 0;
    wait_clocks(100);
    check(!axil_bvalid && write_address_open, "table write answered before initialization ended");
    write_ok(A_IRQ_MASK, IRQ_ALL & ~(32'h1 << IRQ_INIT_DONE));
    reset_dut(6);
    first_clock_access(32'h0000_0A5A);
    expect_reg(A_INIT_STATUS, '1, 0, "INIT_STATUS after a reset during initialization");
    wait_init();
    expect_reg(A_IRQ_STATUS, '1, 32'h800, "IRQ_STATUS once initialization ends again");
    expect_reg(iface_entry(1, 7, 1), 32'h71, 0, "entry whose write waited when reset came");
    check(irq == 0, "irq high with the initialization bit masked again by reset");

    // Reset with a write response held, then with a read response held
    for (int k = 0; k < 2; k++) begin
      $display("tb_regs: reset with a %s response held, clock %0d", k == 0 ? "write" : "read", clock);
      if (k == 0) begin
        fork
          send_address(A_ALPHA);
          send_data(32'h6666_6666);
        join
        wait_offered(0, "write response before reset");
      end else begin
        send_read_address(A_ID);
        wait_offered(1, "read response before reset");
      end
      wait_clocks(5);
      reset_dut(3);
      check(!axil_bvalid && !axil_rvalid, "a response held before reset is still offered after it");
      first_clock_access(32'h0000_0B00 + k);
      wait_init();
      expect_reg(A_ALPHA, '1, 0, "ALPHA after a reset");
    end
    axil_rules = 0;
  endtask

  // Flow tables of the PE regulators
  function automatic bit [19:0] flow_word(int pipe, int bank, int flow, int word);
    return 20'h40000 + 20'(32'h10000 * pipe + 32'h2000 * bank + 8 * flow + 4 * word);
  endfunction

  function automatic bit [19:0] flow_binding(int pipe, int flow);
    return 20'h44000 + 20'(32'h10000 * pipe + 4 * flow);
  endfunction

  task automatic expect_access(bit write, bit [19:0] addr, bit [31:0] data, bit [1:0] want_resp, int lat_min,
                               int lat_max, output bit [31:0] value);
    bit [1:0] resp;
    int latency;
    if (write) axil_write_full(addr, data, 4'hF, 0, resp, latency);
    else axil_read_full(addr, 0, value, resp, latency);
    check(resp == want_resp && (want_resp != OKAY || (latency >= lat_min && latency <= lat_max)),
          $sformatf("%s of 0x%05h answered %0d after %0d clocks", write ? "write" : "read", addr, resp, latency));
  endtask

  // Test 10: flow tables, their staging, bindings and range
  task automatic test_flow_tables();
    bit [31:0] value;
    int flows = FLOWS_PER_PIPE;
    int picks[3] = '{0, 1, FLOWS_PER_PIPE - 1};
    wait_init();

    // Contracts and bindings after initialization
    $display("tb_regs: flow tables after initialization, clock %0d", clock);
    for (int q = 0; q < 4; q++)
      foreach (picks[i]) begin
        for (int b = 0; b < 2; b++)
          for (int w = 0; w < 2; w++) begin
            expect_access(0, flow_word(q, b, picks[i], w), 0, OKAY, 5, 6, value);
            check(value == 0, $sformatf("pipe %0d bank %0d flow %0d word %0d reads 0x%08h after reset", q, b,
                                        picks[i], w, value));
          end
        expect_access(0, flow_binding(q, picks[i]), 0, OKAY, 5, 6, value);
        check(value == 0, $sformatf("pipe %0d flow %0d bound to port %0d after reset", q, picks[i], value));
      end

    // Write and read back every picked entry, word 0 staged
    $display("tb_regs: flow table writes, clock %0d", clock);
    for (int q = 0; q < 4; q++)
      foreach (picks[i])
        for (int b = 0; b < 2; b++) begin
          expect_access(1, flow_word(q, b, picks[i], 0), pattern_of(flow_word(q, b, picks[i], 0), 3), OKAY,
                        LAT_REG_WRITE, LAT_REG_WRITE, value);
          expect_access(1, flow_word(q, b, picks[i], 1), pattern_of(flow_word(q, b, picks[i], 1), 3), OKAY, 5, 6,
                        value);
          expect_access(1, flow_binding(q, picks[i]), 32'(q + i + b), OKAY, 5, 6, value);
        end
    for (int q = 0; q < 4; q++)
      foreach (picks[i]) begin
        for (int b = 0; b < 2; b++) begin
          expect_access(0, flow_word(q, b, picks[i], 0), 0, OKAY, 5, 6, value);
          check(value == (pattern_of(flow_word(q, b, picks[i], 0), 3) & 32'h3FFF),
                $sformatf("pipe %0d bank %0d flow %0d cell contract reads 0x%08h", q, b, picks[i], value));
          expect_access(0, flow_word(q, b, picks[i], 1), 0, OKAY, 5, 6, value);
          check(value == (pattern_of(flow_word(q, b, picks[i], 1), 3) & 32'hFF_FFFF),
                $sformatf("pipe %0d bank %0d flow %0d byte contract reads 0x%08h", q, b, picks[i], value));
        end
        expect_access(0, flow_binding(q, picks[i]), 0, OKAY, 5, 6, value);
        check(value == ((q + i + 1) & 3), $sformatf("pipe %0d flow %0d bound to port %0d", q, picks[i], value));
      end

    // The staging register is shared by every flow of every pipe
    expect_access(1, flow_word(1, 0, 5, 0), 32'h0000_1111, OKAY, LAT_REG_WRITE, LAT_REG_WRITE, value);
    expect_access(1, flow_word(3, 1, 9, 0), 32'h0000_2222, OKAY, LAT_REG_WRITE, LAT_REG_WRITE, value);
    expect_access(1, flow_word(1, 0, 5, 1), 32'h0003_3333, OKAY, 5, 6, value);
    expect_access(0, flow_word(1, 0, 5, 0), 0, OKAY, 5, 6, value);
    check(value == 32'h2222, $sformatf("contract written after two staging writes reads 0x%08h", value));
    expect_access(0, flow_word(3, 1, 9, 1), 0, OKAY, 5, 6, value);
    check(value == 0, $sformatf("flow whose word 0 was staged but not committed reads 0x%08h", value));

    // Bindings past the last flow and the rest of the range answer SLVERR
    $display("tb_regs: flow table range, clock %0d", clock);
    for (int q = 0; q < 4; q++) begin
      bit [19:0] outside[3] = '{flow_binding(q, flows), 20'h46000 + 20'(32'h10000 * q),
                                20'h4FFFC + 20'(32'h10000 * q)};
      foreach (outside[k]) begin
        expect_access(1, outside[k], 32'hFFFF_FFFF, SLVERR, 0, 0, value);
        expect_access(0, outside[k], 0, SLVERR, 0, 0, value);
        check(value == 0, $sformatf("unlisted flow address 0x%05h reads 0x%08h", outside[k], value));
      end
    end

    // Reset returns every flow to its initial contracts and binding
    reset_dut(8);
    wait_init();
    for (int q = 0; q < 4; q++)
      foreach (picks[i]) begin
        expect_access(0, flow_word(q, 1, picks[i], 1), 0, OKAY, 5, 6, value);
        check(value == 0, $sformatf("pipe %0d flow %0d byte contract 0x%08h after reset", q, picks[i], value));
        expect_access(0, flow_binding(q, picks[i]), 0, OKAY, 5, 6, value);
        check(value == 0, $sformatf("pipe %0d flow %0d binding %0d after reset", q, picks[i], value));
      end
  endtask

  // Test 12: frames left at a boundary, demoted and then dropped
  localparam int DEMOTE_TC = 7;

  task automatic test_boundary();
    int cycle;
    int left[2];
    longint counted;
    wait_init();
    setup_ports(4, 10000, 0, 3);

    // Port 1 at 10 Gb/s takes 12,500 bytes a cycle, so 20 frames of 1,000 bytes overfill it
    for (int b = 0; b < 2; b++) begin
      write_ok(port_reg(1, b, 'h00C), 32'h0201_0201);
      write_ok(port_reg(1, b, 'h018), 32'd800000 << 12 | 32'd24);
      write_entry(b, 0, 1, 32'h3FFF_0001, 32'h00FF_FFFF);
    end
    drive_enable = 1;
    for (int round = 0; round < 2; round++) begin
      bit demote = round == 0;
      int in_cycle = 0;
      int demoted = 0;
      int order_errors = 0;
      $display("tb_regs: 20 frames into one cycle of port 1, %s at the boundary, clock %0d",
               demote ? "demoted" : "dropped", clock);
      for (int b = 0; b < 2; b++)
        write_ok(port_reg(1, b, 'h01C), 32'h2E << 16 | 32'(DEMOTE_TC) << 8 | 32'h6 << 4 | 32'(demote));
      clear_traffic_counts();
      mid_cycle(1, cycle);
      for (int k = 0; k < 20; k++) offer(0, make_mpls(1000, 1, 0, (cycle + 2) % 4, 8000 + 100 * round + k));
      wait_clocks(4 * 4000);
      drain(500);

      // Sort what left by its TC: the cycle ID in its cycle, the demotion TC later
      for (int k = 0; k < egress_frames[1].size(); k++) begin
        tb_frame frame = egress_frames[1][k];
        int tc = int'(frame.data[16] >> 1) & 7;
        int mark = int'({frame.data[8], frame.data[9], frame.data[10], frame.data[11]}) - 8000 - 100 * round;
        if (tc == (cycle + 2) % 4 && demoted == 0) begin
          if (mark != in_cycle) order_errors++;
          in_cycle++;
        end else if (tc == DEMOTE_TC) begin
          if (mark != in_cycle + demoted) order_errors++;
          demoted++;
        end else begin
          order_errors++;
        end
      end
      left[round] = 20 - in_cycle;
      $display("tb_regs: %0d frames sent in their cycle, %0d sent after it as demoted", in_cycle, demoted);
      check(frames_in[0] == 20 && order_errors == 0 && egress_aborts[1] == 0,
            $sformatf("%0d frames in, %0d out of order or with a wrong TC, %0d aborted", frames_in[0], order_errors,
                      egress_aborts[1]));
      check(in_cycle >= 5 && in_cycle <= 12, $sformatf("%0d frames of 1,000 bytes left in a cycle of 12,500 bytes",
                                                       in_cycle));
      check(demoted == (demote ? left[round] : 0), $sformatf("%0d demoted frames left, %0d were left at the boundary",
                                                             demoted, left[round]));
    end

    // Counters of port 1 over both rounds
    expect_counter(A_CNT_SENT + 20'h40, 40 - left[0] - left[1], "DetNet frames sent on port 1");
    expect_counter(A_CNT_SENT + 20'h48, 1000 * (40 - left[0] - left[1]), "DetNet bytes sent on port 1");
    expect_counter(A_CNT_SENT + 20'h50, left[0], "demoted frames sent on port 1");
    expect_counter(A_CNT_SENT + 20'h58, 1000 * left[0], "demoted bytes sent on port 1");
    expect_counter(A_CNT_SENT + 20'h60, 0, "best-effort frames sent on port 1");
    expect_counter(A_CNT_DEMOTED + 20'h8, left[0], "frames demoted at a boundary on port 1");
    expect_counter(A_CNT_DROP + 20'(32'h100 + 8 * 18), left[1], "boundary drops on port 1");
    for (int p = 0; p < 4; p++) begin
      if (p != 1) expect_counter(A_CNT_DEMOTED + 20'(8 * p), 0, $sformatf("frames demoted on port %0d", p));
    end
    read64(A_CNT_DROP + 20'(32'h100 + 8 * 19), counted);
    check(counted == 0, $sformatf("%0d stale drops on port 1", counted));
  endtask

  // Interface counter words of one (interface, port) in every pipe, written behind the design
  localparam int HIGH_IFACE = 5;
  localparam int HIGH_PORT = 2;
  localparam int HIGH_ENTRY = HIGH_IFACE * 4 + HIGH_PORT;

  task automatic preload_iface_word(int pipe, longint late, longint early, longint over);
    bit [3*64-1:0] word = {over, early, late};
    case (pipe)
      0: begin
        dut.u_statistics.g_iface[0].u_counters.u_ram.g_array.memory[HIGH_ENTRY] = word;
        dut.u_statistics.g_iface[0].u_mirror.g_array.memory[HIGH_ENTRY] = word;
      end
      1: begin
        dut.u_statistics.g_iface[1].u_counters.u_ram.g_array.memory[HIGH_ENTRY] = word;
        dut.u_statistics.g_iface[1].u_mirror.g_array.memory[HIGH_ENTRY] = word;
      end
      2: begin
        dut.u_statistics.g_iface[2].u_counters.u_ram.g_array.memory[HIGH_ENTRY] = word;
        dut.u_statistics.g_iface[2].u_mirror.g_array.memory[HIGH_ENTRY] = word;
      end
      default: begin
        dut.u_statistics.g_iface[3].u_counters.u_ram.g_array.memory[HIGH_ENTRY] = word;
        dut.u_statistics.g_iface[3].u_mirror.g_array.memory[HIGH_ENTRY] = word;
      end
    endcase

    // Mark the word written, because a word never written after reset reads as zero
    dut.u_statistics.word_written[pipe][HIGH_ENTRY] = 1'b1;
  endtask

  // Test 13: interface counters past 32 bits, summed over the pipes
  task automatic test_counter_high();
    longint preload[4][3];
    longint counted[3];
    longint want;
    int cycle;
    wait_init();
    setup_ports(4, 10000, 0, 3);
    clear_traffic_counts();
    for (int b = 0; b < 2; b++) begin
      write_entry(b, HIGH_IFACE, HIGH_PORT, 32'h3FFF_0001, 32'h00FF_FFFF);
      write_ok(port_reg(HIGH_PORT, b, 'h00C), 32'h0201_0201);
    end

    // Preload high counts whose low words carry, in both halves of the sum
    preload[0] = '{64'h1_FFFF_FFFE, 64'h3_0000_0F00, 64'h0_0000_0011};
    preload[1] = '{64'h0_8000_0000, 64'h0_0000_0000, 64'h7_FFFF_FFFF};
    preload[2] = '{64'h2_8000_0100, 64'h5_C000_0000, 64'h0_0000_0000};
    preload[3] = '{64'h1_0000_0007, 64'h1_4000_0001, 64'h0_0000_0001};
    $display("tb_regs: preloading interface %0d to port %0d on four pipes, clock %0d", HIGH_IFACE, HIGH_PORT, clock);
    @(negedge clk);
    for (int pipe = 0; pipe < 4; pipe++)
      preload_iface_word(pipe, preload[pipe][0], preload[pipe][1], preload[pipe][2]);
    counted = '{0, 0, 0};
    drive_enable = 1;

    // Send late and early frames on pipe 0, then on pipe 2 after a rebinding
    for (int pipe = 0; pipe < 4; pipe += 2) begin
      write_ok(A_IFACE_PIPE, 32'h0000_00E4 | (32'(pipe) << (2 * HIGH_IFACE)));
      mid_cycle(HIGH_PORT, cycle);
      for (int k = 0; k < 3 + pipe; k++) begin
        offer(pipe, make_mpls(80, HIGH_PORT, HIGH_IFACE, cycle, 100 * pipe + k));
        counted[0]++;
      end
      for (int k = 0; k < 2 + pipe / 2; k++) begin
        offer(pipe, make_mpls(80, HIGH_PORT, HIGH_IFACE, (cycle + 3) % 4, 100 * pipe + 50 + k));
        counted[1]++;
      end
      drain(300);
      $display("tb_regs: pipe %0d sent, %0d late and %0d early in all, clock %0d", pipe, counted[0], counted[1],
               clock);
    end
    write_ok(A_IFACE_PIPE, 32'h0000_00E4);

    // Read the sums, expected from the preloads and the frames sent
    for (int kind = 0; kind < 3; kind++) begin
      want = counted[kind];
      for (int pipe = 0; pipe < 4; pipe++) want += preload[pipe][kind];
      expect_counter(A_CNT_IFACE + 20'(32'h80 * HIGH_IFACE + 32'h20 * HIGH_PORT + 8 * kind), want,
                     $sformatf("interface counter %0d of interface %0d to port %0d", kind, HIGH_IFACE, HIGH_PORT));
    end
    expect_counter(A_CNT_DROP + 20'(32'h100 * HIGH_PORT + 8 * 10), counted[0], "late drops on the port");
    expect_counter(A_CNT_DROP + 20'(32'h100 * HIGH_PORT + 8 * 11), counted[1], "early drops on the port");
  endtask

  // Flow counter, its mirror and the checker's count, written behind the design
  task automatic preload_flow(int pipe, int flow, longint value);
`ifndef GT_MPLS_ONLY
    case (pipe)
      0: begin
        dut.u_statistics.g_flow[0].u_flow_counters.u_counters.g_array.memory[flow] = value;
        dut.u_statistics.g_flow[0].u_flow_counters.u_mirror.g_array.memory[flow] = value;
        dut.u_statistics.g_flow[0].u_flow_counters.u_flow_counters_checker.counted[flow] = value;
        dut.u_statistics.g_flow[0].u_flow_counters.u_flow_counters_checker.written[flow] = value;
      end
      1: begin
        dut.u_statistics.g_flow[1].u_flow_counters.u_counters.g_array.memory[flow] = value;
        dut.u_statistics.g_flow[1].u_flow_counters.u_mirror.g_array.memory[flow] = value;
        dut.u_statistics.g_flow[1].u_flow_counters.u_flow_counters_checker.counted[flow] = value;
        dut.u_statistics.g_flow[1].u_flow_counters.u_flow_counters_checker.written[flow] = value;
      end
      2: begin
        dut.u_statistics.g_flow[2].u_flow_counters.u_counters.g_array.memory[flow] = value;
        dut.u_statistics.g_flow[2].u_flow_counters.u_mirror.g_array.memory[flow] = value;
        dut.u_statistics.g_flow[2].u_flow_counters.u_flow_counters_checker.counted[flow] = value;
        dut.u_statistics.g_flow[2].u_flow_counters.u_flow_counters_checker.written[flow] = value;
      end
      default: begin
        dut.u_statistics.g_flow[3].u_flow_counters.u_counters.g_array.memory[flow] = value;
        dut.u_statistics.g_flow[3].u_flow_counters.u_mirror.g_array.memory[flow] = value;
        dut.u_statistics.g_flow[3].u_flow_counters.u_flow_counters_checker.counted[flow] = value;
        dut.u_statistics.g_flow[3].u_flow_counters.u_flow_counters_checker.written[flow] = value;
      end
    endcase
`endif
  endtask

  // Longest run of clocks with a last beat taken on each pipe, and the clock of the last one
  bit watch_runs;
  int last_run[4];
  int longest_run[4];
  longint last_beat_clock[4];

  always @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      if (s_tvalid[i] && s_tready[i] && s_tlast[i]) begin
        last_beat_clock[i] = clock;
        last_run[i]++;
        if (watch_runs && last_run[i] > longest_run[i]) longest_run[i] = last_run[i];
      end else begin
        last_run[i] = 0;
      end
    end
  end

  // Over-contract drops expected per pipe and flow, from the frames sent
  longint expected_flow[4][FLOWS_PER_PIPE];
  bit flow_sent[4][FLOWS_PER_PIPE];
  int latency_unused;

  task automatic offer_over_contract(int pipe, int flow, int mark);
    offer(pipe, make_pe(60, 0, pipe, flow, mark));
    flow_sent[pipe][flow] = 1;
    expected_flow[pipe][flow]++;
  endtask

  task automatic expect_flow_counters(string when);
    for (int q = 0; q < 4; q++)
      for (int f = 0; f < FLOWS_PER_PIPE; f++)
        if (flow_sent[q][f])
          expect_counter(flow_counter(q, f), expected_flow[q][f],
                         $sformatf("pipe %0d flow %0d over-contract counter %s", q, f, when));
  endtask

  // Test 14: over-contract counters per PE flow
  task automatic test_flow_counters();
    bit [31:0] value;
    bit [1:0] resp;
    longint total;
    longint count_before;
    longint count_after;
    int mark = 0;
    int last = FLOWS_PER_PIPE - 1;
    int flows[4] = '{3, FLOWS_PER_PIPE - 1, 17, 40};
    int earliest = -1;
    wait_init();
    setup_ports(4, 10000, 0, 3);
    clear_traffic_counts();
    foreach (expected_drops[p, r]) expected_drops[p][r] = 0;
    for (int q = 0; q < 4; q++)
      for (int f = 0; f < FLOWS_PER_PIPE; f++) begin
        expected_flow[q][f] = 0;
        flow_sent[q][f] = 0;
      end

    // Counters read 0 after initialization, with their latency, and past the last flow answer SLVERR
    $display("tb_regs: flow counters after initialization, clock %0d", clock);
    for (int q = 0; q < 4; q++) begin
      int picks[3] = '{0, 1, last};
      foreach (picks[i])
        for (int w = 0; w < 2; w++) begin
          expect_access(0, flow_counter(q, picks[i]) + 20'(4 * w), 0, OKAY, LAT_FLOW_COUNTER, LAT_FLOW_COUNTER,
                        value);
          check(value == 0, $sformatf("pipe %0d flow %0d counter word %0d reads 0x%08h after reset", q, picks[i],
                                      w, value));
        end
      for (int w = 0; w < 2; w++) begin
        expect_access(0, flow_counter(q, FLOWS_PER_PIPE) + 20'(4 * w), 0, SLVERR, 0, 0, value);
        check(value == 0, $sformatf("pipe %0d counter past the last flow reads 0x%08h", q, value));
        expect_access(1, flow_counter(q, FLOWS_PER_PIPE) + 20'(4 * w), 32'hFFFF_FFFF, SLVERR, 0, 0, value);
      end
    end

    // Counts past 32 bits, one whose low word carries on the first drop and one on the tenth
    @(negedge clk);
    preload_flow(2, 5, 64'h0_FFFF_FFF6);
    preload_flow(3, 9, 64'h2_FFFF_FFFF);
    expected_flow[2][5] = 64'h0_FFFF_FFF6;
    expected_flow[3][9] = 64'h2_FFFF_FFFF;
    flow_sent[2][5] = 1;
    flow_sent[3][9] = 1;

    // One drop a clock on pipe 1: one flow alone, then two, three and four flows in turn,
    // so that each drop finds the one before it one, two, three and four clocks ahead
    $display("tb_regs: over-contract drops on four pipes, clock %0d", clock);
    for (int k = 0; k < 160; k++) offer_over_contract(1, flows[0], mark++);
    for (int n = 2; n <= 4; n++)
      for (int k = 0; k < 30 * n; k++) offer_over_contract(1, flows[k%n], mark++);
    for (int k = 0; k < 200; k++) offer_over_contract(1, flows[$urandom_range(0, 3)], mark++);

    // Flow port drops of the same flow, which are not counted per flow
    for (int k = 0; k < 4; k++) begin
      offer(1, make_pe(60, 1, 1, flows[0], mark++));
      expected_drops[1][9]++;
    end

    // The carries on pipes 2 and 3, and the same flow index on pipe 0. Flow 5 of pipe 2 meets
    // itself three, then two clocks apart before its carry, two apart across it, then one and three
    for (int k = 0; k < 12; k++) offer_over_contract(2, 5 + k % 3, mark++);
    for (int k = 0; k < 16; k++) offer_over_contract(2, 5 + k % 2, mark++);
    for (int k = 0; k < 10; k++) offer_over_contract(2, 5, mark++);
    for (int k = 0; k < 9; k++) offer_over_contract(2, 5 + k % 3, mark++);
    for (int k = 0; k < 3; k++) offer_over_contract(3, 9, mark++);
    for (int k = 0; k < 5; k++) offer_over_contract(3, last, mark++);
    for (int k = 0; k < 7; k++) offer_over_contract(0, flows[0], mark++);
    foreach (longest_run[i]) longest_run[i] = 0;
    watch_runs = 1;
    drive_enable = 1;
    drain(500);
    watch_runs = 0;
    $display("tb_regs: longest runs of frames on consecutive clocks %0d %0d %0d %0d", longest_run[0],
             longest_run[1], longest_run[2], longest_run[3]);
    check(longest_run[1] >= 160, $sformatf("pipe 1 took at most %0d frames on consecutive clocks", longest_run[1]));
    check(longest_run[2] >= 30, $sformatf("pipe 2 took at most %0d frames on consecutive clocks", longest_run[2]));

    // Every counter of the bench, the per-port counters, and no count on flows not sent
    total = 0;
    for (int q = 0; q < 4; q++)
      for (int f = 0; f < FLOWS_PER_PIPE; f++) total += expected_flow[q][f];
    total -= 64'h0_FFFF_FFF6 + 64'h2_FFFF_FFFF;
    expect_flow_counters("after traffic");
    expect_counter(A_CNT_DROP + 20'(8 * 8), total, "over-contract drops on port 0");
    expect_counter(A_CNT_DROP + 20'(32'h100 + 8 * 9), expected_drops[1][9], "flow port drops on port 1");
    for (int q = 0; q < 4; q++) begin
      expect_counter(flow_counter(q, 2), 0, $sformatf("pipe %0d flow 2, never sent", q));
      if (q != 1) expect_counter(flow_counter(q, flows[2]), 0, $sformatf("pipe %0d flow %0d", q, flows[2]));
    end

    // Neither a read, a write nor a binding write clears a counter
    $display("tb_regs: reads, writes and binding writes leave the counters, clock %0d", clock);
    expect_access(1, flow_counter(1, flows[0]), 32'h0, OKAY, 0, 100, value);
    expect_access(1, flow_counter(1, flows[0]) + 4, 32'h0, OKAY, 0, 100, value);
    expect_access(1, flow_counter(3, 9), 32'hFFFF_FFFF, OKAY, 0, 100, value);
    write_ok(flow_binding(1, flows[0]), 0);
    write_ok(flow_binding(2, 5), 0);
    expect_flow_counters("after reads, writes and binding writes");

    // The high word read is the latch of the last low word read, of any counter
    read_ok(flow_counter(3, 9), value);
    read_ok(flow_counter(1, flows[0]) + 4, value);
    check(value == 32'(expected_flow[3][9] >> 32), $sformatf("high word after another counter's low word 0x%08h",
                                                             value));

    // A drop shows in a read taken FLOW_COUNT_CLOCKS after its last beat
    $display("tb_regs: clocks from a drop to its count, clock %0d", clock);
    for (int offset = FLOW_COUNT_CLOCKS - 3; offset <= FLOW_COUNT_CLOCKS + 1; offset++) begin
      int taken = frames_in[1];
      longint start;
      read64(flow_counter(1, flows[1]), count_before);
      offer_over_contract(1, flows[1], mark++);
      start = clock;
      while (frames_in[1] == taken && clock - start < 1000) @(negedge clk);
      check(frames_in[1] == taken + 1, "frame for the count latency not taken");
      while (clock < last_beat_clock[1] + offset) @(negedge clk);
      axil_read_full(flow_counter(1, flows[1]), 1, value, resp, latency_unused);
      check(resp == OKAY && last_ar_clock == last_beat_clock[1] + offset,
            $sformatf("read address taken %0d clocks after the last beat, wanted %0d",
                      last_ar_clock - last_beat_clock[1], offset));
      count_after = {count_before[63:32], value};
      if (count_after == count_before + 1 && earliest < 0) earliest = offset;
      if (offset >= FLOW_COUNT_CLOCKS)
        check(count_after == count_before + 1,
              $sformatf("read %0d clocks after the last beat gives %0d, %0d before the drop", offset, count_after,
                        count_before));
      drain(100);
    end
    $display("tb_regs: the earliest read with the drop was taken %0d clocks after the last beat", earliest);
    expect_flow_counters("after the latency drops");

    // Reset clears every counter, the preloaded ones included
    $display("tb_regs: flow counters after a reset, clock %0d", clock);
    reset_dut(8);
    wait_init();
    for (int q = 0; q < 4; q++)
      for (int f = 0; f < FLOWS_PER_PIPE; f++) expected_flow[q][f] = 0;
    expect_flow_counters("after reset");
  endtask

  // Test selection
  initial begin
    rst_n = 0;
    clock = 0;
    ptp_ns = START_NS;
    ptp_frac = 0;
    ptp_step = 0;
    pending_step_ns = 0;
    drive_enable = 0;
    check_reset_levels = 0;
    axil_rules = 0;
    pause_percent = 0;
    for (int i = 0; i < 4; i++) begin
      s_tvalid[i] = 0;
      s_tdata[i] = '0;
      s_tkeep[i] = '0;
      s_tlast[i] = 0;
      s_tuser[i] = '0;
      m_tready[i] = 1;
    end
    axil_idle();
    max_clocks = 2_000_000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs_reset_values";
    void'($value$plusargs("MAX_CLOCKS=%d", max_clocks));
    $display("tb_regs: test %s", test_name);
    build_map();

    // Reset from the random start state
    repeat (8) @(posedge clk);
    @(negedge clk);
    check_reset_levels = 1;
    rst_n = 1;
    case (test_name)
      "regs_reset_values": test_reset_values();
      "regs_irq": test_irq();
      "regs_first_clock": test_first_clock();
      "regs_counters": test_counters();
      "regs_handshakes": test_handshakes();
      "regs_drops": test_drops();
      "regs_occupancy": test_occupancy();
      "regs_errors": test_errors();
      "regs_reset_held": test_reset_held();
      "regs_flow_tables": test_flow_tables();
      "regs_health": test_health();
      "regs_boundary": test_boundary();
      "regs_counter_high": test_counter_high();
      "regs_flow_counters": test_flow_counters();
      "regs_qm_ecc": test_qm_ecc();
      default: begin
        $display("TEST FAILED unknown test %s", test_name);
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    wait_clocks(10);
    $display("tb_regs: %0d checks, %0d errors at clock %0d", checks, errors, clock);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
