// Ingress frame parser

module gt_parser
  import gt_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          gt_axis_if.mon     axis,
          gt_cfg_if.unit     cfg,
          gt_cycle_if.user   cycle,
          gt_parse_if.parser parse
);

  // Header bytes that hold every field the parser reads
  localparam int HDR_BYTES = 38;
  localparam int HDR_W = HDR_BYTES * 8;
  localparam int MAX_LABELS = 4;
  localparam int LABEL_CNT_W = 3;
  localparam int KEEP_CNT_W = $clog2(KEEP_W + 1);
  localparam logic [BEAT_CNT_W-1:0] BEAT_CNT_MAX = '1;

  // Ethertypes
  localparam logic [15:0] ETYPE_CTAG = 16'h8100;
  localparam logic [15:0] ETYPE_STAG = 16'h88A8;
  localparam logic [15:0] ETYPE_MPLS_UC = 16'h8847;
  localparam logic [15:0] ETYPE_MPLS_MC = 16'h8848;
  localparam logic [15:0] ETYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETYPE_IPV6 = 16'h86DD;

  // Offsets of the ethertype and the layer-3 header with zero, one and two VLAN tags
  localparam int ETYPE_OFFSET_0 = 12;
  localparam int VLAN_BYTES = 4;
  localparam int L3_OFFSET_0 = 14;
  localparam int LABEL_BYTES = 4;

  typedef enum logic [1:0] {
    L3_OTHER = 2'd0,
    L3_MPLS  = 2'd1,
    L3_IPV4  = 2'd2,
    L3_IPV6  = 2'd3
  } l3_kind_e;

  // Structure found in the header, before any table is consulted
  typedef struct packed {
    l3_kind_e                           l3_kind;
    logic [TAG_OFFSET_W-1:0]            l3_offset;
    logic [LABEL_CNT_W-1:0]             labels;
    logic [MAX_LABELS-1:0][CYCLE_W-1:0] label_tc;
    logic [DSCP_W-1:0]                  dscp;
  } header_t;

  // Stage 0: beats of the frame in progress
  logic                          beat;
  logic                          first_beat;
  logic         [BEAT_CNT_W-1:0] beat_count;
  logic                          keep_broken;
  logic         [     HDR_W-1:0] header_bytes;
  in_user_t                      user;

  // Stage 1: frame closed, header and last beat held
  logic                          s1_valid;
  in_user_t                      s1_user;
  logic         [BEAT_CNT_W-1:0] s1_beats;
  logic         [    KEEP_W-1:0] s1_last_keep;
  logic                          s1_keep_broken;
  logic         [     HDR_W-1:0] s1_header_bytes;

  logic         [KEEP_CNT_W-1:0] s1_last_bytes;
  logic                          s1_last_keep_ok;
  logic         [     LEN_W-1:0] s1_length;
  header_t                       s1_header;

  // Stage 2: measured and parsed, tables consulted at the decision point
  logic                          s2_valid;
  in_user_t                      s2_user;
  logic         [     LEN_W-1:0] s2_length;
  logic                          s2_bad_keep;
  logic                          s2_giant;
  header_t                       s2_header;

  logic                          bank;
  logic         [           2:0] tag_mode;
  logic         [     CYCLE_W:0] dscp_entry;
  logic                          detnet;
  logic                          tag_present;
  logic                          tag_valid;
  logic         [   CYCLE_W-1:0] in_cycle;
  tag_loc_t                      tag_loc;
  drop_reason_e                  drop;

  assign beat = axis.tvalid && axis.tready;

  // Track frame boundaries and beat count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat  <= 1'b1;
      beat_count  <= '0;
      keep_broken <= 1'b0;
    end else if (beat) begin
      first_beat <= axis.tlast;
      if (axis.tlast) begin
        beat_count  <= '0;
        keep_broken <= 1'b0;
      end else begin
        if (beat_count != BEAT_CNT_MAX) begin
          beat_count <= beat_count + 1'b1;
        end
        if (!(&axis.tkeep)) begin
          keep_broken <= 1'b1;
        end
      end
    end
  end

  // Hold the header and sideband of the first beat
  always_ff @(posedge clk) begin
    if (beat && first_beat) begin
      header_bytes <= axis.tdata[HDR_W-1:0];
      user         <= in_user_t'(axis.tuser);
    end
  end

  // Close the frame on its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= beat && axis.tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (beat && axis.tlast) begin
      s1_user         <= first_beat ? in_user_t'(axis.tuser) : user;
      s1_header_bytes <= first_beat ? axis.tdata[HDR_W-1:0] : header_bytes;
      s1_beats        <= (beat_count == BEAT_CNT_MAX) ? BEAT_CNT_MAX : beat_count + 1'b1;
      s1_last_keep    <= axis.tkeep;
      s1_keep_broken  <= keep_broken;
    end
  end

  // Measure the frame from its last tkeep
  assign s1_last_bytes = KEEP_CNT_W'($countones(s1_last_keep));
  assign s1_last_keep_ok = s1_last_keep[0] && !(|(s1_last_keep[KEEP_W-1:1] & ~s1_last_keep[KEEP_W-2:0]));
  assign s1_length = {s1_beats - 1'b1, 6'b0} + LEN_W'(s1_last_bytes);

  // Find VLAN tags, MPLS labels and the IP header
  function automatic logic [15:0] header_word(input logic [HDR_W-1:0] bytes, input int offset);
    return {bytes[offset*8+:8], bytes[(offset+1)*8+:8]};
  endfunction

  function automatic logic is_vlan(input logic [15:0] etype);
    return (etype == ETYPE_CTAG) || (etype == ETYPE_STAG);
  endfunction

  function automatic header_t parse_header(input logic [HDR_W-1:0] bytes);
    header_t        result;
    logic           vlan_0;
    logic           vlan_1;
    logic    [15:0] etype;
    logic    [ 7:0] version_byte;
    logic    [ 1:0] class_top;
    logic    [ 5:0] tos_top;
    logic    [ 3:0] label_low;
    logic           bottom;
    int             l3_base;

    vlan_0 = is_vlan(header_word(bytes, ETYPE_OFFSET_0));
    vlan_1 = vlan_0 && is_vlan(header_word(bytes, ETYPE_OFFSET_0 + VLAN_BYTES));
    if (vlan_1) begin
      etype   = header_word(bytes, ETYPE_OFFSET_0 + 2 * VLAN_BYTES);
      l3_base = L3_OFFSET_0 + 2 * VLAN_BYTES;
    end else if (vlan_0) begin
      etype   = header_word(bytes, ETYPE_OFFSET_0 + VLAN_BYTES);
      l3_base = L3_OFFSET_0 + VLAN_BYTES;
    end else begin
      etype   = header_word(bytes, ETYPE_OFFSET_0);
      l3_base = L3_OFFSET_0;
    end
    result.l3_offset = TAG_OFFSET_W'(l3_base);

    // Read up to four labels, stopping after the bottom of stack
    result.labels = '0;
    bottom = 1'b0;
    for (int depth = 0; depth < MAX_LABELS; depth++) begin
      label_low = bytes[(l3_base+depth*LABEL_BYTES+2)*8+:4];
      result.label_tc[depth] = label_low[3:1];
      if (!bottom) begin
        result.labels = LABEL_CNT_W'(depth + 1);
      end
      bottom = bottom || label_low[0];
    end

    version_byte = bytes[l3_base*8+:8];
    class_top = bytes[(l3_base+1)*8+6+:2];
    tos_top = bytes[(l3_base+1)*8+2+:6];
    if ((etype == ETYPE_MPLS_UC) || (etype == ETYPE_MPLS_MC)) begin
      result.l3_kind = L3_MPLS;
    end else if ((etype == ETYPE_IPV4) && (version_byte[7:4] == 4'd4)) begin
      result.l3_kind = L3_IPV4;
    end else if ((etype == ETYPE_IPV6) && (version_byte[7:4] == 4'd6)) begin
      result.l3_kind = L3_IPV6;
    end else begin
      result.l3_kind = L3_OTHER;
    end

    if (result.l3_kind == L3_IPV6) begin
      result.dscp = {version_byte[3:0], class_top};
    end else begin
      result.dscp = tos_top;
    end
    return result;
  endfunction

  assign s1_header = parse_header(s1_header_bytes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_user     <= s1_user;
    s2_length   <= s1_length;
    s2_bad_keep <= s1_keep_broken || !s1_last_keep_ok;
    s2_giant    <= (s1_beats == BEAT_CNT_MAX) || (s1_length > LEN_W'(MAX_FRAME_BYTES));
    s2_header   <= s1_header;
  end

  // Look up tag mode and DSCP map in the bank of the decision point
  assign bank = cycle.bank[s2_user.port];
  assign tag_mode = cfg.iface_tag_mode[s2_user.iface][s2_user.port][bank];
  assign dscp_entry = cfg.port_cfg[s2_user.port][bank].dscp_to_cycle[s2_header.dscp];
  assign detnet = (s2_user.cls == CLASS_TRANSIT) || (s2_user.cls == CLASS_PE);

  // Locate the tag field named by the tag mode
  always_comb begin
    tag_present = 1'b0;
    tag_valid   = 1'b0;
    in_cycle    = '0;
    tag_loc     = '{kind: TAG_NONE, offset: '0};
    if (tag_mode < TAG_MODE_DSCP) begin
      tag_present = (s2_header.l3_kind == L3_MPLS) && (s2_header.labels > tag_mode);
      tag_valid = tag_present;
      in_cycle = s2_header.label_tc[tag_mode[1:0]];
      tag_loc = '{
          kind: TAG_MPLS,
          offset: s2_header.l3_offset + TAG_OFFSET_W'({tag_mode[1:0], 2'b00})
      };
    end else if (tag_mode == TAG_MODE_DSCP) begin
      tag_present = (s2_header.l3_kind == L3_IPV4) || (s2_header.l3_kind == L3_IPV6);
      tag_valid = tag_present && dscp_entry[CYCLE_W];
      in_cycle = dscp_entry[CYCLE_W-1:0];
      tag_loc = '{
          kind: (s2_header.l3_kind == L3_IPV6) ? TAG_IPV6 : TAG_IPV4,
          offset: s2_header.l3_offset
      };
    end
  end

  // Pick the drop reason of highest priority
  always_comb begin
    if (s2_bad_keep) begin
      drop = DROP_BAD_KEEP;
    end else if (s2_giant) begin
      drop = DROP_GIANT;
    end else if (s2_length < LEN_W'(MIN_FRAME_BYTES)) begin
      drop = DROP_RUNT;
    end else if (s2_user.cls > CLASS_PE) begin
      drop = DROP_BAD_CLASS;
    end else if (!PE_EN && (s2_user.cls == CLASS_PE)) begin
      drop = DROP_PE_NOT_BUILT;
    end else if (!IP_EN && detnet && (tag_mode == TAG_MODE_DSCP)) begin
      drop = DROP_IP_NOT_BUILT;
    end else if (detnet && !tag_present) begin
      drop = DROP_NO_TAG;
    end else if ((s2_user.cls == CLASS_TRANSIT) && !tag_valid) begin
      drop = DROP_NO_TAG;
    end else begin
      drop = DROP_NONE;
    end
  end

  // Register the result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parse.valid <= 1'b0;
    end else begin
      parse.valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    parse.result.port     <= s2_user.port;
    parse.result.iface    <= s2_user.iface;
    parse.result.flow     <= s2_user.flow;
    parse.result.cls      <= s2_user.cls;
    parse.result.length   <= s2_length;
    parse.result.in_cycle <= detnet ? in_cycle : '0;
    parse.result.tag_loc  <= detnet ? tag_loc : '{kind: TAG_NONE, offset: '0};
    parse.result.drop     <= drop;
  end

endmodule
