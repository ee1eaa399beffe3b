// Top-level testbench classes

`timescale 1ps / 1ps

package gt_tb_pkg;

  // Reference model
  import "DPI-C" function void gtm_reset();
  import "DPI-C" function void gtm_set(input int field, input int a, input int b, input longint value);
  import "DPI-C" function void gtm_clock(input longint clock, input longint ns, input int frac, input int step);
  import "DPI-C" function void gtm_byte(input int value);
  import "DPI-C" function int gtm_frame(input int pipe, input longint last_clock, input longint first_clock,
                                        input int tuser, input int keep_error);
  import "DPI-C" function longint gtm_verdict(input int id, input int field);
  import "DPI-C" function int gtm_frames();
  import "DPI-C" function int gtm_abi();
  import "DPI-C" function int gtm_depart(input int id, input int port, input longint first_clock,
                                         input longint start_ns, input longint end_ns, input int aborted);
  import "DPI-C" function string gtm_error();
  import "DPI-C" function int gtm_errors();
  import "DPI-C" function longint gtm_bcount(input int port);
  import "DPI-C" function int gtm_cycle_id(input int port);
  import "DPI-C" function longint gtm_boundary_ns(input int port, input longint bcount);
  import "DPI-C" function int gtm_quiet(input int port, input longint clock, input int margin);
  import "DPI-C" function longint gtm_drops(input int port, input int reason);
  import "DPI-C" function longint gtm_drops_open(input int port, input int reason);
  import "DPI-C" function longint gtm_if_count(input int iface, input int port, input int reason);
  import "DPI-C" function longint gtm_flow_over_contract(input int pipe, input int flow);
  import "DPI-C" function longint gtm_flow_over_open(input int pipe, input int flow);
  import "DPI-C" function longint gtm_sent_frames(input int port, input int kind);
  import "DPI-C" function longint gtm_sent_bytes(input int port, input int kind);
  import "DPI-C" function longint gtm_resyncs(input int port);
  import "DPI-C" function longint gtm_be_bytes(input int port, input int cls);
  import "DPI-C" function longint gtm_be_share_ppm(input int port, input int cls);
  import "DPI-C" function int gtm_finish(input longint clock);
  import "DPI-C" function longint gtm_occupancy(input int kind, input int port);
  import "DPI-C" function int gtm_check_accounts();
  import "DPI-C" function int gtm_dwrr_replay(input int port);
  import "DPI-C" function longint gtm_dwrr_checks();
  import "DPI-C" function int gtm_dwrr_edge(input int port, input longint from_clock, input longint to_clock);
  import "DPI-C" function longint gtm_be_empty(input int port, input int cls, input longint from_clock,
                                               input longint to_clock, input int kind);
  import "DPI-C" function longint gtm_account_open(input int kind, input int port, input int cls);
  import "DPI-C" function longint gtm_class_used(input int port, input int cls);
  import "DPI-C" function void gtm_mac_wait(input int port);
  import "DPI-C" function longint gtm_mac_waits(input int port);

  // Model settings, numbered as in the model
  localparam int F_PORT_N = 0;
  localparam int F_PORT_TC_NS = 1;
  localparam int F_PORT_PHASE_NS = 2;
  localparam int F_PORT_DMIN = 3;
  localparam int F_PORT_DMAX = 4;
  localparam int F_PORT_PE_DMIN = 5;
  localparam int F_PORT_PE_LOOKAHEAD = 6;
  localparam int F_PORT_GUARD_NS = 7;
  localparam int F_PORT_ALLOWANCE_NS = 8;
  localparam int F_PORT_LEAD_NS = 9;
  localparam int F_PORT_OVERHEAD = 10;
  localparam int F_PORT_BYTE_TIME_FS = 11;
  localparam int F_PORT_DEMOTE = 12;
  localparam int F_PORT_DEMOTE_CLASS = 13;
  localparam int F_PORT_DEMOTE_TC = 14;
  localparam int F_PORT_DEMOTE_DSCP = 15;
  localparam int F_PORT_QUANTUM = 16;
  localparam int F_PORT_CYCLE_TO_DSCP = 17;
  localparam int F_PORT_DSCP_TO_CYCLE = 18;
  localparam int F_IF_ENABLE = 19;
  localparam int F_IF_TAG_MODE = 20;
  localparam int F_IF_OFFSET = 21;
  localparam int F_IF_BUDGET_BYTES = 22;
  localparam int F_IF_BUDGET_CELLS = 23;
  localparam int F_FLOW_BYTES = 24;
  localparam int F_FLOW_CELLS = 25;
  localparam int F_FLOW_PORT = 26;
  localparam int F_PORT_ENABLE = 27;
  localparam int F_RESERVE_CELLS = 28;
  localparam int F_SHARED_CELLS = 29;
  localparam int F_ALPHA_LOG2 = 30;
  localparam int F_IF_PIPE = 31;
  localparam int F_SWAP_ARM = 32;
  localparam int F_BUILD_PE = 33;
  localparam int F_BUILD_IP = 34;
  localparam int F_PUBLISH_MIN = 35;
  localparam int F_PUBLISH_MAX = 36;
  localparam int F_STEP_SETTLE = 37;
  localparam int F_BCOUNT_START = 38;
  localparam int F_RELEASE_SLACK = 39;
  localparam int F_REFUND_LAG = 40;
  localparam int F_CELLS_EXACT = 41;
  localparam int F_WINDOW_OFFSET = 42;
  localparam int F_BUDGET_EXTRA = 43;
  localparam int F_SETTLE = 44;
  localparam int F_RELEASE_DELAY = 45;
  localparam int F_BE_OPEN = 46;
  localparam int F_CHARGE_BY_LENGTH = 47;
  localparam int F_SHORT_ONE_CELL = 48;
  localparam int F_ENQUEUE_LAG = 49;
  localparam int F_DWRR_LEAD = 50;
  localparam int F_DWRR_MIN = 51;
  localparam int F_DWRR_MARGIN_NS = 52;
  localparam int F_DWRR_QUEUE_LAG = 53;
  localparam int F_BUILD_CELLS = 54;
  localparam int F_BUILD_FLOWS = 55;
  localparam int F_PORT_BCOUNT = 56;
  localparam int F_NUM = 57;

  localparam int V_STATE = 0;
  localparam int V_DROP = 1;
  localparam int V_PORT = 2;
  localparam int V_DETNET = 3;
  localparam int V_QUEUE = 4;
  localparam int V_TAG = 5;
  localparam int V_TARGET_B = 6;
  localparam int V_CELLS = 7;
  localparam int V_LENGTH = 8;
  localparam int V_IN_CYCLE = 9;
  localparam int V_AMBIGUOUS = 10;
  localparam int V_ALT_DROP = 11;
  localparam int V_ALT_QUEUE = 12;
  localparam int V_ALT_TAG = 13;
  localparam int V_FATE = 14;
  localparam int V_FIT = 15;
  localparam int V_EXPECT_KIND = 16;
  localparam int V_EXPECT_VALUE = 17;
  localparam int V_PIPE = 18;
  localparam int V_CLASS = 19;
  localparam int V_IFACE = 20;
  localparam int V_TAG_OFFSET = 21;
  localparam int V_CHARGE = 22;
  localparam int V_NUM = 23;

  // Occupancy kinds, numbered as in the model
  localparam int OCC_TOTAL = 0;
  localparam int OCC_FREE = 1;
  localparam int OCC_QUEUED = 2;
  localparam int OCC_RESERVE = 3;
  localparam int OCC_SHARED = 4;
  localparam int OCC_IN_FLIGHT = 5;

  localparam int NUM_REASONS = 22;
  localparam int R_LATE = 10;
  localparam int R_EARLY = 11;
  localparam int R_OVER_BUDGET = 12;

  localparam int CLOCK_PS = 2500;

  // Register map
  localparam bit [19:0] REG_ID = 20'h00000;
  localparam bit [19:0] REG_BUILD = 20'h00004;
  localparam bit [19:0] REG_INIT_STATUS = 20'h00008;
  localparam bit [19:0] REG_PORT_ENABLE = 20'h0000C;
  localparam bit [19:0] REG_IRQ_STATUS = 20'h00010;
  localparam bit [19:0] REG_IRQ_MASK = 20'h00014;
  localparam bit [19:0] REG_SHARED_CELLS = 20'h0001C;
  localparam bit [19:0] REG_RESERVE_CELLS = 20'h00020;
  localparam bit [19:0] REG_ALPHA = 20'h00030;
  localparam bit [19:0] REG_IFACE_PIPE = 20'h00040;
  localparam bit [19:0] REG_SWAP = 20'h00100;
  localparam bit [19:0] REG_FREE_CELLS = 20'h00210;
  localparam bit [19:0] REG_RESERVE_USED = 20'h00220;
  localparam bit [19:0] REG_RECLAIM_USED = 20'h00230;
  localparam bit [19:0] REG_SHARED_USED = 20'h00240;
  localparam bit [19:0] REG_IN_FLIGHT = 20'h00244;
  localparam bit [19:0] REG_CLASS_USED = 20'h00280;
  localparam bit [19:0] REG_BANKED = 20'h10000;
  localparam bit [19:0] REG_IFACE_TABLE = 20'h20000;
  localparam bit [19:0] REG_FLOW_TABLE = 20'h40000;
  localparam bit [19:0] REG_DROPS = 20'h80000;
  localparam bit [19:0] REG_SENT = 20'h80400;
  localparam bit [19:0] REG_RESYNCS = 20'h80500;
  localparam bit [19:0] REG_IF_COUNTERS = 20'h90000;
  localparam int ID_VALUE = 32'h47544346;

  // Port settings in force, for tags chosen as a frame starts
  int grid_n[4] = '{8, 8, 8, 8};
  int grid_tc[4] = '{10000, 10000, 10000, 10000};
  longint grid_phase[4];
  int grid_dscp[4][8];

  function automatic bit [19:0] banked(int port, int bank, int offset);
    return REG_BANKED + 20'(port * 'h800 + bank * 'h400 + offset);
  endfunction

  // Seeded generator for bulk data, far faster than randomize()
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // Uniform in [0, n)
    function int below(int n);
      if (n <= 1) return 0;
      return int'(next64() % longint'(n));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // One frame with its sideband
  class tb_frame;
    byte unsigned data[$];
    int pipe;
    int port;
    int iface;
    int flow;
    int cls;
    bit keep_error;
    int mpls_offset = -1;
    int labels;
    int ip_offset = -1;
    int ip_version;
    int tag;
    int model_id = -1;
    longint last_clock;
    int gap_before;

    // First beat only on a clock whose buffer count mod 16 is this, if set
    int start_phase = -1;

    // Incoming cycle chosen as the frame starts: a distance d from the current
    // cycle, or an upstream sender's cycle seen through a link delay
    int tag_mode = -1;
    int offset;
    int want_d = -1;
    longint sender_delay_ns = -1;
    longint chosen_b = -1;

    function int tuser();
      return port | iface << 2 | flow << 8 | cls << 18;
    endfunction

    function int length();
      return data.size();
    endfunction

    // Mark the frame in its source MAC, which nothing in the path rewrites
    function void set_tag(int value);
      tag = value;
      if (data.size() < 12) return;
      data[6] = 8'h02;
      data[7] = 8'(pipe);
      data[8] = value[31:24];
      data[9] = value[23:16];
      data[10] = value[15:8];
      data[11] = value[7:0];
    endfunction

    // Write the incoming cycle into the field the interface reads
    function void set_cycle(int cycle);
      if (tag_mode == 4) set_dscp(grid_dscp[port][cycle&7]);
      else set_tc(cycle);
    endfunction

    // Set every label's TC to the incoming cycle
    function void set_tc(int cycle);
      for (int depth = 0; depth < labels; depth++) begin
        int at = mpls_offset + 4 * depth + 2;
        if (at < data.size()) data[at] = (data[at] & 8'hF1) | 8'((cycle & 7) << 1);
      end
    endfunction

    // Set the DSCP and keep the IPv4 checksum right
    function void set_dscp(int dscp);
      if (ip_offset < 0 || ip_offset + 20 > data.size()) return;
      if (ip_version == 4) begin
        data[ip_offset+1] = 8'(dscp << 2) | (data[ip_offset+1] & 8'h03);
        ipv4_checksum();
      end else if (ip_version == 6) begin
        data[ip_offset] = (data[ip_offset] & 8'hF0) | 8'(dscp >> 2);
        data[ip_offset+1] = 8'((dscp & 3) << 6) | (data[ip_offset+1] & 8'h3F);
      end
    endfunction

    function void ipv4_checksum();
      int unsigned sum = 0;
      data[ip_offset+10] = 0;
      data[ip_offset+11] = 0;
      for (int i = 0; i < 20; i += 2) sum += {data[ip_offset+i], data[ip_offset+i+1]};
      while (sum >> 16 != 0) sum = (sum & 16'hFFFF) + (sum >> 16);
      sum = ~sum;
      data[ip_offset+10] = sum[15:8];
      data[ip_offset+11] = sum[7:0];
    endfunction

    function tb_frame copy();
      tb_frame f = new();
      f.data = data;
      f.pipe = pipe;
      f.port = port;
      f.iface = iface;
      f.flow = flow;
      f.cls = cls;
      f.keep_error = keep_error;
      f.mpls_offset = mpls_offset;
      f.labels = labels;
      f.ip_offset = ip_offset;
      f.ip_version = ip_version;
      f.gap_before = gap_before;
      f.start_phase = start_phase;
      f.tag_mode = tag_mode;
      f.offset = offset;
      f.want_d = want_d;
      f.sender_delay_ns = sender_delay_ns;
      f.chosen_b = chosen_b;
      return f;
    endfunction
  endclass

  // Frames built from a seeded generator: VLAN tags, labels, IPv4 or IPv6
  class tb_frame_builder;
    tb_rng rng;

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    function void put16(tb_frame f, int value);
      f.data.push_back(8'(value >> 8));
      f.data.push_back(8'(value));
    endfunction

    function tb_frame build(int length, int vlans, int labels, int ip_version, int tc, int dscp, int ttl);
      tb_frame f = new();
      int head;
      int inner;
      head = 14 + 4 * vlans + 4 * labels + (ip_version == 4 ? 28 : ip_version == 6 ? 48 : 0);
      while (head > length && labels > 1) begin
        labels--;
        head -= 4;
      end
      while (head > length && vlans > 0) begin
        vlans--;
        head -= 4;
      end
      if (head > length) begin
        ip_version = 0;
        head = 14 + 4 * vlans + 4 * labels;
      end
      inner = labels > 0 ? 'h8847 : ip_version == 4 ? 'h0800 : ip_version == 6 ? 'h86DD : 'h88B5;

      // Link layer and VLAN tags
      f.data.push_back(8'h00);
      f.data.push_back(8'h1B);
      f.data.push_back(8'h21);
      for (int i = 0; i < 3; i++) f.data.push_back(8'(rng.below(256)));
      for (int i = 0; i < 6; i++) f.data.push_back(8'h00);
      if (vlans == 2) begin
        put16(f, 'h88A8);
        put16(f, rng.range(1, 4094));
        put16(f, 'h8100);
        put16(f, rng.range(1, 4094));
      end else if (vlans == 1) begin
        put16(f, 'h8100);
        put16(f, rng.range(1, 4094));
      end
      put16(f, inner);

      // Label stack
      if (labels > 0) f.mpls_offset = f.data.size();
      f.labels = labels;
      for (int depth = 0; depth < labels; depth++) begin
        int label = rng.range(16, (1 << 20) - 1);
        f.data.push_back(8'(label >> 12));
        f.data.push_back(8'(label >> 4));
        f.data.push_back(8'(label << 4) | 8'((tc & 7) << 1) | 8'(depth == labels - 1));
        f.data.push_back(8'(ttl - depth));
      end

      // IP and UDP headers
      f.ip_version = ip_version;
      if (ip_version == 4) begin
        f.ip_offset = f.data.size();
        f.data.push_back(8'h45);
        f.data.push_back(8'(dscp << 2) | 8'(rng.below(4)));
        put16(f, length - f.ip_offset);
        put16(f, rng.below(65536));
        put16(f, 0);
        f.data.push_back(8'(ttl));
        f.data.push_back(8'd17);
        put16(f, 0);
        f.data.push_back(8'd10);
        f.data.push_back(8'(rng.below(256)));
        f.data.push_back(8'(rng.below(256)));
        f.data.push_back(8'd1);
        f.data.push_back(8'd10);
        f.data.push_back(8'd255);
        f.data.push_back(8'd0);
        f.data.push_back(8'd2);
        f.ipv4_checksum();
      end else if (ip_version == 6) begin
        f.ip_offset = f.data.size();
        f.data.push_back(8'h60 | 8'(dscp >> 2));
        f.data.push_back(8'((dscp & 3) << 6));
        put16(f, rng.below(65536));
        put16(f, length - f.ip_offset - 40);
        f.data.push_back(8'd17);
        f.data.push_back(8'(ttl));
        for (int i = 0; i < 32; i++) f.data.push_back(i == 0 ? 8'h20 : i == 1 ? 8'h01 : 8'(rng.below(256)));
      end
      if (ip_version != 0) begin
        put16(f, rng.range(1024, 65535));
        put16(f, 3784);
        put16(f, length - f.data.size());
        put16(f, 0);
      end

      // Payload
      while (f.data.size() < length) f.data.push_back(8'(rng.below(256)));
      return f;
    endfunction

    // Random encapsulation of a given length
    function tb_frame any(int length, bit detnet, int tc, bit dscp_tag);
      int labels = dscp_tag ? 0 : rng.range(1, 4);
      int ip_version = dscp_tag ? (rng.chance(50) ? 4 : 6) : rng.below(3) * 2;
      if (ip_version == 2) ip_version = 4;
      if (!detnet && rng.chance(30)) labels = 0;
      return build(length, rng.below(3), labels, ip_version, tc, 0, rng.range(2, 255));
    endfunction

    // Frame length: mostly small, a share of large ones up to the maximum
    function int length(int max_length);
      int pick = rng.below(100);
      int value;
      if (pick < 45) value = rng.range(60, 128);
      else if (pick < 85) value = rng.range(129, 1514);
      else value = rng.range(1515, 9212);
      return value > max_length ? max_length : value;
    endfunction
  endclass

  // Frames from a case file written by the scapy generator
  class tb_case_reader;
    static function int hexval(byte c);
      if (c >= "0" && c <= "9") return c - "0";
      if (c >= "a" && c <= "f") return c - "a" + 10;
      if (c >= "A" && c <= "F") return c - "A" + 10;
      return -1;
    endfunction

    static function int read(string path, ref tb_frame frames[$]);
      int fd;
      string line;
      int count = 0;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      while (!$feof(fd)) begin
        int pipe, port, iface, flow, cls, length, keep, mpls, labels, ip, version;
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "frame %d %d %d %d %d %d %d %d %d %d %d", pipe, port, iface, flow, cls, length, keep,
                    mpls, labels, ip, version) != 11) begin
          $fclose(fd);
          return -2;
        end
        begin
          tb_frame f = new();
          f.pipe = pipe;
          f.port = port;
          f.iface = iface;
          f.flow = flow;
          f.cls = cls;
          f.keep_error = keep[0];
          f.mpls_offset = mpls;
          f.labels = labels;
          f.ip_offset = ip;
          f.ip_version = version;
          while (f.data.size() < length) begin
            string beat = "";
            void'($fgets(beat, fd));
            for (int i = 0; i + 1 < beat.len() && f.data.size() < length; i += 2) begin
              int high = hexval(beat[i]);
              int low = hexval(beat[i+1]);
              if (high < 0 || low < 0) break;
              f.data.push_back(8'(high * 16 + low));
            end
            if ($feof(fd)) break;
          end
          if (f.data.size() != length) begin
            $fclose(fd);
            return -3;
          end
          frames.push_back(f);
          count++;
        end
      end
      $fclose(fd);
      return count;
    endfunction
  endclass

  // Capture file in pcap format with nanosecond time stamps
  class tb_pcap_writer;
    int fd;

    function new(string path);
      fd = $fopen(path, "wb");
      if (fd == 0) return;
      put32(32'hA1B23C4D);
      put32(32'h00040002);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    endfunction

    function void put32(int unsigned value);
      for (int i = 0; i < 4; i++) $fwrite(fd, "%c", 8'(value >> (8 * i)));
    endfunction

    function void write(longint ns, const ref byte unsigned data[$]);
      if (fd == 0) return;
      put32(32'(ns / 1000000000));
      put32(32'(ns % 1000000000));
      put32(data.size());
      put32(data.size());
      foreach (data[i]) $fwrite(fd, "%c", data[i]);
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // AXI4-Lite master, one access at a time
  class tb_axil_master;
    virtual gt_tb_axil_if vif;
    int timeout = 20000;
    int errors;

    function new(virtual gt_tb_axil_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.awvalid = 0;
      vif.wvalid = 0;
      vif.bready = 0;
      vif.arvalid = 0;
      vif.rready = 0;
      vif.awaddr = 0;
      vif.araddr = 0;
      vif.wdata = 0;
      vif.wstrb = 0;
    endfunction

    // Inputs change on the falling edge, outputs are sampled on the rising edge
    task write(bit [19:0] addr, bit [31:0] data, output bit [1:0] resp);
      bit aw_done = 0;
      bit w_done = 0;
      int waited = 0;
      @(negedge vif.clk);
      vif.awaddr = addr;
      vif.awvalid = 1;
      vif.wdata = data;
      vif.wstrb = 4'hF;
      vif.wvalid = 1;
      vif.bready = 1;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready) aw_done = 1;
        if (vif.wvalid && vif.wready) w_done = 1;
        @(negedge vif.clk);
        if (aw_done) vif.awvalid = 0;
        if (w_done) vif.wvalid = 0;
        if (++waited > timeout) begin
          errors++;
          $error("AXI4-Lite write to 0x%05h not taken in %0d clocks", addr, timeout);
          idle();
          resp = 2'b11;
          return;
        end
      end
      forever begin
        @(posedge vif.clk);
        if (vif.bvalid) begin
          resp = vif.bresp;
          break;
        end
        if (++waited > timeout) begin
          errors++;
          $error("AXI4-Lite write to 0x%05h got no response", addr);
          resp = 2'b11;
          break;
        end
      end
      @(negedge vif.clk);
      vif.bready = 0;
    endtask

    task read(bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
      int waited = 0;
      @(negedge vif.clk);
      vif.araddr = addr;
      vif.arvalid = 1;
      vif.rready = 1;
      forever begin
        @(posedge vif.clk);
        if (vif.arready) break;
        if (++waited > timeout) begin
          errors++;
          $error("AXI4-Lite read of 0x%05h not taken", addr);
          idle();
          data = 0;
          resp = 2'b11;
          return;
        end
      end
      @(negedge vif.clk);
      vif.arvalid = 0;
      forever begin
        if (vif.rvalid) begin
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
        @(posedge vif.clk);
        if (vif.rvalid) begin
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
        @(negedge vif.clk);
        if (++waited > timeout) begin
          errors++;
          $error("AXI4-Lite read of 0x%05h got no data", addr);
          data = 0;
          resp = 2'b11;
          break;
        end
      end
      @(negedge vif.clk);
      vif.rready = 0;
    endtask

    task write_ok(bit [19:0] addr, bit [31:0] data);
      bit [1:0] resp;
      write(addr, data, resp);
      if (resp != 2'b00) begin
        errors++;
        $error("AXI4-Lite write to 0x%05h answered %0d", addr, resp);
      end
    endtask

    task read_ok(bit [19:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read(addr, data, resp);
      if (resp != 2'b00) begin
        errors++;
        $error("AXI4-Lite read of 0x%05h answered %0d", addr, resp);
      end
    endtask

    // Counter: low word first, which latches the high word
    task read64(bit [19:0] addr, output longint value);
      bit [31:0] low;
      bit [31:0] high;
      read_ok(addr, low);
      read_ok(addr + 4, high);
      value = {high, low};
    endtask
  endclass

  // Configuration, written to the block and to the model alike
  class tb_config;
    tb_axil_master axil;
    bit [31:0] alpha_word;
    bit [31:0] iface_pipe_word[4];
    bit [3:0] enabled;

    function new(tb_axil_master axil);
      this.axil = axil;
    endfunction

    task port_cycle(int port, int bank, int n, int tc_ns, longint phase_ns);
      axil.write_ok(banked(port, bank, 'h000), 32'(n) | 32'(tc_ns) << 16);
      axil.write_ok(banked(port, bank, 'h004), phase_ns[31:0]);
      axil.write_ok(banked(port, bank, 'h008), phase_ns[63:32]);
      gtm_set(F_PORT_N, port, bank, n);
      gtm_set(F_PORT_TC_NS, port, bank, tc_ns);
      gtm_set(F_PORT_PHASE_NS, port, bank, phase_ns);
    endtask

    task port_window(int port, int bank, int dmin, int dmax, int pe_dmin, int pe_lookahead);
      axil.write_ok(banked(port, bank, 'h00C), 32'(dmin) | 32'(dmax) << 8 | 32'(pe_dmin) << 16 |
                                               32'(pe_lookahead) << 24);
      gtm_set(F_PORT_DMIN, port, bank, dmin);
      gtm_set(F_PORT_DMAX, port, bank, dmax);
      gtm_set(F_PORT_PE_DMIN, port, bank, pe_dmin);
      gtm_set(F_PORT_PE_LOOKAHEAD, port, bank, pe_lookahead);
    endtask

    task port_egress(int port, int bank, int guard_ns, int allowance_ns, int lead_ns, int overhead, int byte_fs);
      axil.write_ok(banked(port, bank, 'h010), 32'(guard_ns) | 32'(allowance_ns) << 16);
      axil.write_ok(banked(port, bank, 'h014), 32'(lead_ns));
      axil.write_ok(banked(port, bank, 'h018), 32'(overhead) | 32'(byte_fs) << 12);
      gtm_set(F_PORT_GUARD_NS, port, bank, guard_ns);
      gtm_set(F_PORT_ALLOWANCE_NS, port, bank, allowance_ns);
      gtm_set(F_PORT_LEAD_NS, port, bank, lead_ns);
      gtm_set(F_PORT_OVERHEAD, port, bank, overhead);
      gtm_set(F_PORT_BYTE_TIME_FS, port, bank, byte_fs);
    endtask

    task port_boundary(int port, int bank, bit demote, int demote_class, int demote_tc, int demote_dscp);
      axil.write_ok(banked(port, bank, 'h01C), 32'(demote) | 32'(demote_class) << 4 | 32'(demote_tc) << 8 |
                                               32'(demote_dscp) << 16);
      gtm_set(F_PORT_DEMOTE, port, bank, demote);
      gtm_set(F_PORT_DEMOTE_CLASS, port, bank, demote_class);
      gtm_set(F_PORT_DEMOTE_TC, port, bank, demote_tc);
      gtm_set(F_PORT_DEMOTE_DSCP, port, bank, demote_dscp);
    endtask

    task quantum(int port, int bank, int cls, int bytes);
      axil.write_ok(banked(port, bank, 'h020 + 4 * cls), 32'(bytes));
      gtm_set(F_PORT_QUANTUM, port, bank << 8 | cls, bytes);
    endtask

    task cycle_to_dscp(int port, int bank, int cycle, int dscp);
      axil.write_ok(banked(port, bank, 'h040 + 4 * cycle), 32'(dscp));
      gtm_set(F_PORT_CYCLE_TO_DSCP, port, bank << 8 | cycle, dscp);
    endtask

    task dscp_to_cycle(int port, int bank, int dscp, int cycle, bit valid);
      axil.write_ok(banked(port, bank, 'h100 + 4 * dscp), 32'(cycle) | 32'(valid) << 3);
      gtm_set(F_PORT_DSCP_TO_CYCLE, port, bank << 8 | dscp, cycle | int'(valid) << 3);
    endtask

    task iface(int f, int port, int bank, bit enable, int tag_mode, int offset, int budget_bytes, int budget_cells);
      bit [19:0] addr = REG_IFACE_TABLE + 20'(bank * 'h1000 + f * 'h20 + port * 'h8);
      axil.write_ok(addr, 32'(enable) | 32'(tag_mode) << 4 | 32'(offset) << 8 | 32'(budget_cells) << 16);
      axil.write_ok(addr + 4, 32'(budget_bytes));
      gtm_set(F_IF_ENABLE, f, bank << 2 | port, enable);
      gtm_set(F_IF_TAG_MODE, f, bank << 2 | port, tag_mode);
      gtm_set(F_IF_OFFSET, f, bank << 2 | port, offset);
      gtm_set(F_IF_BUDGET_BYTES, f, bank << 2 | port, budget_bytes);
      gtm_set(F_IF_BUDGET_CELLS, f, bank << 2 | port, budget_cells);
    endtask

    // Flow contracts and binding of a pipe's PE regulator
    task flow_contract(int pipe, int f, int bank, int bytes, int cells);
      bit [19:0] addr = REG_FLOW_TABLE + 20'(pipe * 'h10000 + bank * 'h2000 + f * 8);
      axil.write_ok(addr, 32'(cells));
      axil.write_ok(addr + 4, 32'(bytes));
      gtm_set(F_FLOW_BYTES, pipe, bank << 16 | f, bytes);
      gtm_set(F_FLOW_CELLS, pipe, bank << 16 | f, cells);
    endtask

    task flow_port(int pipe, int f, int port);
      axil.write_ok(REG_FLOW_TABLE + 20'(pipe * 'h10000 + 'h4000 + f * 4), 32'(port));
      gtm_set(F_FLOW_PORT, pipe, f, port);
    endtask

    task iface_pipe(int f, int pipe);
      iface_pipe_word[f/16][2*(f%16)+:2] = 2'(pipe);
      axil.write_ok(REG_IFACE_PIPE + 20'(4 * (f / 16)), iface_pipe_word[f/16]);
      gtm_set(F_IF_PIPE, f, 0, pipe);
    endtask

    task reserve(int port, int cells);
      axil.write_ok(REG_RESERVE_CELLS + 20'(4 * port), 32'(cells));
      gtm_set(F_RESERVE_CELLS, port, 0, cells);
    endtask

    task shared(int cells);
      axil.write_ok(REG_SHARED_CELLS, 32'(cells));
      gtm_set(F_SHARED_CELLS, 0, 0, cells);
    endtask

    task alpha(int cls, int code);
      alpha_word[4*cls+:4] = 4'(code);
      axil.write_ok(REG_ALPHA, alpha_word);
      gtm_set(F_ALPHA_LOG2, cls, 0, code);
    endtask

    // The model starts a port's grid on the clock the write is answered
    task enable_ports(bit [3:0] mask);
      enabled = mask;
      axil.write_ok(REG_PORT_ENABLE, 32'(mask));
      for (int p = 0; p < 4; p++) gtm_set(F_PORT_ENABLE, p, 0, mask[p]);
    endtask

    task swap(int port, longint target);
      axil.write_ok(REG_SWAP + 20'(32 * port + 4), target[31:0]);
      axil.write_ok(REG_SWAP + 20'(32 * port), 1);
      gtm_set(F_SWAP_ARM, port, 0, target);
    endtask
  endclass

  // Sending side of one ingress pipe
  class tb_npu_driver;
    virtual gt_tb_axis_if #(22) vif;
    int pipe;
    tb_frame queue[$];
    tb_frame current;
    int beat;
    longint first_clock;
    int idle_left;
    int pause_percent;
    int stalls;
    bit stalled_now;
    bit avoid_boundaries;
    bit avoid_crossing;
    bit modelled = 1;
    longint phase_zero;
    int sent;
    tb_rng rng;
    tb_pcap_writer pcap;

    // Driven on the next falling edge
    bit next_valid;
    bit [511:0] next_data;
    bit [63:0] next_keep;
    bit next_last;
    bit [21:0] next_user;

    function new(virtual gt_tb_axis_if #(22) vif, int pipe, longint unsigned seed);
      this.vif = vif;
      this.pipe = pipe;
      rng = new(seed);
    endfunction

    function bit busy();
      return current != null || queue.size() != 0;
    endfunction

    function void flush();
      queue.delete();
      current = null;
      next_valid = 0;
      next_last = 0;
    endfunction

    // Rising edge: take the handshake and choose the next beat
    function void choose_cycle(tb_frame f, longint node_ns);
      int n = grid_n[f.port];
      int cycle;
      if (f.tag_mode < 0) return;
      if (f.want_d >= 0) begin
        f.chosen_b = gtm_bcount(f.port);
        cycle = (gtm_cycle_id(f.port) + f.want_d - f.offset + 2 * n) % n;
      end else if (f.sender_delay_ns >= 0) begin
        longint sent_ns = node_ns - f.sender_delay_ns - grid_phase[f.port];
        cycle = int'((sent_ns / grid_tc[f.port]) % n);
      end else begin
        return;
      end
      f.set_cycle(cycle);
    endfunction

    function void tick(longint clock, longint node_ns);
      bit accepted = vif.tvalid && vif.tready;

      // A pause inside a frame, ours or the lane's, can cost the frame a cell
      if (current != null && beat > 0 && !accepted) begin
        if (!stalled_now) stalls++;
        stalled_now = 1;
      end else begin
        stalled_now = 0;
      end
      if (accepted && current != null) begin
        if (beat == 0) begin
          first_clock = clock;
          stalls = 0;
        end
        if (next_last) begin
          if (modelled) begin
            foreach (current.data[i]) gtm_byte(current.data[i]);
            current.model_id = gtm_frame(pipe, clock, first_clock, current.tuser(),
                                         int'(current.keep_error) | stalls << 1);
          end
          current.last_clock = clock;
          if (pcap != null) pcap.write(clock * CLOCK_PS / 1000, current.data);
          sent++;
          current = null;
        end else begin
          beat++;
        end
      end
      if (accepted || !next_valid) load(clock, node_ns);
    endfunction

    function void load(longint clock, longint node_ns);
      int beats;
      int bytes;
      next_valid = 0;
      next_last = 0;
      if (current == null) begin
        if (queue.size() == 0) return;
        if (idle_left < 0) idle_left = queue[0].gap_before;
        if (idle_left > 0) begin
          idle_left--;
          return;
        end
        // A beat chosen now is taken on the next clock at the earliest
        if (queue[0].start_phase >= 0 && (clock + 1 - phase_zero) % 16 != queue[0].start_phase) return;
        beats = (queue[0].length() + 63) / 64;
        if (avoid_boundaries && !gtm_quiet(queue[0].port, clock + beats + 1 + 2, 4)) return;
        // A frame whose distance is chosen now must be decided in this cycle
        if (avoid_crossing && queue[0].want_d >= 0) begin
          int port = queue[0].port;
          longint into = (node_ns - grid_phase[port]) % grid_tc[port];
          if ((grid_tc[port] - into) * 2 / 5 < beats + 40) return;
        end
        current = queue.pop_front();
        idle_left = -1;
        beat = 0;
        choose_cycle(current, node_ns);
      end else if (pause_percent > 0 && rng.chance(pause_percent)) begin
        return;
      end
      beats = (current.length() + 63) / 64;
      bytes = current.length() - 64 * beat;
      if (bytes > 64) bytes = 64;
      next_valid = 1;
      next_last = beat == beats - 1;
      next_data = '0;
      for (int i = 0; i < bytes; i++) next_data[8*i+:8] = current.data[64*beat+i];
      next_keep = bytes >= 64 ? '1 : (64'd1 << bytes) - 1;
      // A broken keep: a hole in the last beat, or a short beat that is not last
      if (current.keep_error && next_last) next_keep = bytes > 2 ? next_keep & ~64'h2 : 64'h5;
      next_user = 22'(current.tuser());
    endfunction

    // Falling edge: drive
    function void drive();
      vif.tvalid = next_valid;
      vif.tdata = next_data;
      vif.tkeep = next_keep;
      vif.tlast = next_last;
      vif.tuser = next_user;
    endfunction
  endclass

  // One frame as the MAC saw it, with its wire times in node time
  class tb_departure;
    byte unsigned data[$];
    longint start_ns;
    longint end_ns;
    longint first_clock;
    bit abort;
  endclass

  // Receiving side of one egress port: a MAC draining at 100 Gb/s
  class tb_mac_model;
    virtual gt_tb_axis_if #(1) vif;
    int port;
    tb_rng rng;
    tb_pcap_writer pcap;
    int expect_fd;
    byte unsigned frame[$];
    bit in_frame;
    longint first_clock;
    longint first_node_ns;
    longint fifo_quarters;       // MAC buffer in quarter bytes
    longint fifo_limit = 4 * 2048;
    int stall_percent;
    longint wire_free_ps;
    longint wire_busy_ps;
    bit next_ready;
    bit waited;                  // a first beat held back this clock while the wire was idle
    longint waits;
    longint last_wait_clock = -1;
    longint stall_from = -1;     // clocks of a stall in front of a first beat, none if negative
    longint stall_until = -1;
    int frames;
    int errors;
    int beats;
    string last_error;

    // Completed frames for the scoreboard
    tb_departure done[$];

    function new(virtual gt_tb_axis_if #(1) vif, int port, longint unsigned seed);
      this.vif = vif;
      this.port = port;
      rng = new(seed);
    endfunction

    function void tick(longint clock, longint node_ns);
      bit accepted = vif.tvalid && vif.tready;

      // Drain 31.25 bytes a clock
      fifo_quarters -= 125;
      if (fifo_quarters < 0) fifo_quarters = 0;

      // Note a first beat held back while the wire runs idle
      waited = vif.tvalid && !vif.tready && !in_frame && wire_free_ps < (clock + 1) * CLOCK_PS;
      if (waited) begin
        waits++;
        last_wait_clock = clock;
      end

      if (in_frame && !vif.tvalid) begin
        errors++;
        last_error = $sformatf("port %0d: gap inside a frame at clock %0d", port, clock);
      end
      if (accepted) begin
        int bytes = 0;
        beats++;
        if (!in_frame) begin
          in_frame = 1;
          first_clock = clock;
          first_node_ns = node_ns;
          frame.delete();
        end
        for (int i = 0; i < 64; i++) begin
          if (vif.tkeep[i]) begin
            frame.push_back(vif.tdata[8*i+:8]);
            bytes++;
          end
        end
        if (!vif.tlast && bytes != 64) begin
          errors++;
          last_error = $sformatf("port %0d: short beat before the last at clock %0d", port, clock);
        end
        fifo_quarters += 4 * bytes;
        if (vif.tlast) begin
          longint real_ps = first_clock * CLOCK_PS;
          longint start_ps = real_ps > wire_free_ps ? real_ps : wire_free_ps;
          longint length = frame.size();
          longint start_ns = first_node_ns + (start_ps - real_ps) / 1000;
          longint end_ns = start_ns + ((8 + length + 4) * 80 + 999) / 1000;
          wire_free_ps = start_ps + (length + 24) * 80;
          wire_busy_ps += (length + 24) * 80;
          fifo_quarters += 4 * 24;
          begin
            tb_departure d = new();
            d.data = frame;
            d.start_ns = start_ns;
            d.end_ns = end_ns;
            d.first_clock = first_clock;
            d.abort = vif.tuser[0];
            done.push_back(d);
          end
          if (pcap != null && !vif.tuser[0]) pcap.write(start_ns, frame);
          in_frame = 0;
          frames++;
        end
      end

      // The MAC holds ready high inside a frame and may stall between frames
      if (in_frame) next_ready = 1;
      else if (clock + 1 >= stall_from && clock + 1 < stall_until) next_ready = 0;
      else next_ready = fifo_quarters <= fifo_limit && !(stall_percent > 0 && rng.chance(stall_percent));
    endfunction

    function void drive();
      vif.tready = next_ready;
    endfunction

    // Reset: a frame in progress is gone
    function void abandon();
      in_frame = 0;
      frame.delete();
      fifo_quarters = 0;
      next_ready = 0;
      waited = 0;
      stall_from = -1;
      stall_until = -1;
    endfunction
  endclass

endpackage
