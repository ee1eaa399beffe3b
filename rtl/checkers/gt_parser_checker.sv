// Parser checks

module gt_parser_checker
  import gt_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tvalid,
    input logic                          tready,
    input logic          [   DATA_W-1:0] tdata,
    input logic          [   KEEP_W-1:0] tkeep,
    input logic                          tlast,
    input logic          [IN_USER_W-1:0] tuser,
    input logic                          parse_valid,
    input parse_result_t                 result
);

  typedef logic [DATA_W+KEEP_W+IN_USER_W:0] beat_t;

  logic  frame_end;
  logic  detnet;
  beat_t beat;
  beat_t waiting_beat_q;
  logic  waiting_q;

  assign frame_end = tvalid && tready && tlast;
  assign detnet = (result.cls == CLASS_TRANSIT) || (result.cls == CLASS_PE);
  assign beat = {tdata, tkeep, tlast, tuser};

  // Remember a beat left waiting until the stream offers a beat again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (tvalid) begin
      waiting_q <= !tready;
    end
  end

  always_ff @(posedge clk) begin
    if (tvalid && !tready) begin
      waiting_beat_q <= beat;
    end
  end

  // A waiting beat comes back unchanged; a regulator hold may close the pipe for one clock
  // in between, which the parser cannot see
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q && tvalid |-> beat == waiting_beat_q)
  else $error("ingress beat changed before it was accepted");

  a_stream_gap :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q && !tvalid |=> tvalid)
  else $error("waiting ingress beat withdrawn for more than one clock");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tready, parse_valid}))
  else $error("ingress handshake or parse valid unknown");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && (result.drop == DROP_NONE) |->
      !$isunknown(
      result
  ))
  else $error("forwarded parse result unknown");

  // One result per frame at the fixed latency
  a_result_follows_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> ##LAT_PARSE parse_valid)
  else $error("frame closed without a parse result");

  a_result_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid |-> $past(frame_end, LAT_PARSE))
  else $error("parse result without a frame");

  // Only parser reasons, and a forwarded frame is well formed
  a_parser_reason :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid |-> result.drop inside {
      DROP_NONE, DROP_RUNT, DROP_GIANT, DROP_BAD_KEEP, DROP_BAD_CLASS, DROP_NO_TAG,
      DROP_PE_NOT_BUILT, DROP_IP_NOT_BUILT
  })
  else $error("parser gave a reason of another unit");

  a_length_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && (result.drop == DROP_NONE) |->
      (result.length >= LEN_W'(MIN_FRAME_BYTES)) && (result.length <= LEN_W'(MAX_FRAME_BYTES)))
  else $error("frame of bad length forwarded");

  a_class_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && (result.drop == DROP_NONE) |->
      result.cls <= CLASS_PE)
  else $error("bad class forwarded");

  a_detnet_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && (result.drop == DROP_NONE)
      && detnet |-> (result.tag_loc.kind != TAG_NONE))
  else $error("DetNet frame forwarded without a tag location");

  a_best_effort_untagged :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && !detnet |->
      (result.tag_loc.kind == TAG_NONE))
  else $error("best-effort frame given a tag location");

  a_no_ip_in_mpls_build :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && (result.drop == DROP_NONE)
      && !IP_EN |-> (result.tag_loc.kind inside {TAG_NONE, TAG_MPLS}))
  else $error("IP tag forwarded in the MPLS-only build");

  a_no_pe_in_mpls_build :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && (result.drop == DROP_NONE)
      && !PE_EN |-> (result.cls != CLASS_PE))
  else $error("PE frame forwarded without the regulator");

endmodule

bind gt_parser gt_parser_checker u_parser_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .tvalid     (axis.tvalid),
    .tready     (axis.tready),
    .tdata      (axis.tdata),
    .tkeep      (axis.tkeep),
    .tlast      (axis.tlast),
    .tuser      (axis.tuser),
    .parse_valid(parse.valid),
    .result     (parse.result)
);
