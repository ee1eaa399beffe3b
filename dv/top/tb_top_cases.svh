// Top-level requirement cases

  localparam bit [19:0] REG_PEAKS = 20'h80600;
  localparam int R_OVER_CONTRACT = 8;
  localparam int R_WRONG_PIPE = 14;
  localparam int R_RESERVE_FULL = 15;
  localparam int R_POOL_FULL = 16;
  localparam int R_CLASS_THRESHOLD = 17;
  localparam int R_BOUNDARY = 18;
  localparam int ENQUEUE_CLOCKS = gt_pkg::LAT_DECISION + 2;

  // Occupancy sampled through the control port while traffic runs
  bit sampling;
  int samples;
  longint shared_peak;
  longint reserve_peak[4];

  // Bytes placed by the model per target count, for the frames a filter picks
  function automatic void placed_by_count(int cls, int pipe, int flow, int iface, int port,
                                          ref longint bytes[longint]);
    foreach (sent[tag]) begin
      tb_frame f = sent[tag];
      int id = f.model_id;
      longint target;
      if (id < 0 || f.cls != cls || f.pipe != pipe || f.port != port) continue;
      if (cls == 9 && f.flow != flow) continue;
      if (cls == 8 && f.iface != iface) continue;
      if (gtm_verdict(id, V_DROP) != 0) continue;
      target = gtm_verdict(id, V_TARGET_B);
      bytes[target] += f.length();
    end
  endfunction

  // Every count from the first to the last must be filled to the limit, the
  // last one at most to it
  function automatic void check_filled(string name, longint bytes[longint], longint limit, int min_counts);
    longint first = -1;
    longint last = -1;
    foreach (bytes[b]) begin
      if (first < 0) first = b;
      last = b;
    end
    $display("tb_top: %s placed in counts %0d to %0d", name, first, last);
    check(first >= 0 && last - first + 1 >= min_counts,
          $sformatf("%s placed in %0d counts, at least %0d expected", name, first < 0 ? 0 : last - first + 1,
                    min_counts));
    for (longint b = first; b <= last && first >= 0; b++) begin
      longint seen = bytes.exists(b) ? bytes[b] : 0;
      check(seen <= limit, $sformatf("%s got %0d bytes in count %0d, limit %0d", name, seen, b, limit));
      if (b < last)
        check(seen == limit, $sformatf("%s got %0d bytes in count %0d, %0d fit", name, seen, b, limit));
    end
  endfunction

  // Bytes seen leaving per count must be the bytes placed
  function automatic void check_departed(string name, longint placed[longint], longint departed[longint]);
    foreach (placed[b]) begin
      longint seen = departed.exists(b) ? departed[b] : 0;
      check(seen == placed[b], $sformatf("%s: %0d bytes left in count %0d, %0d placed", name, seen, b, placed[b]));
    end
  endfunction

  task automatic read_drops(int port, int reason, output longint value);
    axil.read64(REG_DROPS + 20'('h100 * port + 8 * reason), value);
  endtask

  // Over-contract counter of a flow: low word at 0x48000 + 0x10000 q + 8 f
  localparam bit [19:0] REG_FLOW_OVER = 20'h48000;
  localparam int FLOW_SAMPLES = 8;

  function automatic bit [19:0] flow_over_address(int pipe, int flow);
    return REG_FLOW_OVER + 20'(pipe * 'h10000 + 8 * flow);
  endfunction

  // Read a flow's counter low word first, each word answering OKAY
  task automatic read_flow_over(int pipe, int flow, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    bit [1:0] low_resp;
    bit [1:0] high_resp;
    axil.read(flow_over_address(pipe, flow), low, low_resp);
    axil.read(flow_over_address(pipe, flow) + 4, high, high_resp);
    check(low_resp == 2'b00 && high_resp == 2'b00,
          $sformatf("counter of flow %0d of pipe %0d answered %0d and %0d", flow, pipe, low_resp, high_resp));
    value = {high, low};
  endtask

  // Read one flow's counter while its traffic runs, until watch_flow is
  // cleared. The model counts a drop 8 clocks after the frame's last beat and
  // the counter must include it from 11 clocks, so the model's count is taken
  // 3 clocks before each read's address goes out, and again once the read
  // returns. Every value must lie between the two, within the open frames,
  // and never fall.
  bit watch_flow;
  bit watch_flow_done;

  task automatic watch_flow_counter(int pipe, int flow);
    longint last = 0;
    int reads = 0;
    int rising = 0;
    while (watch_flow) begin
      longint lowest = gtm_flow_over_contract(pipe, flow) - gtm_flow_over_open(pipe, flow);
      longint highest;
      longint value;
      wait_clocks(3);
      read_flow_over(pipe, flow, value);
      highest = gtm_flow_over_contract(pipe, flow) + gtm_flow_over_open(pipe, flow);
      check(value >= lowest && value <= highest,
            $sformatf("flow %0d of pipe %0d read %0d over contract at clock %0d, model %0d to %0d", flow, pipe, value,
                      clock, lowest, highest));
      check(value >= last, $sformatf("flow %0d of pipe %0d fell from %0d to %0d at clock %0d", flow, pipe, last, value,
                                     clock));
      if (value > last) rising++;
      last = value;
      reads++;
    end
    $display("tb_top: flow %0d of pipe %0d read %0d times during its traffic, %0d of them higher than the last", flow,
             pipe, reads, rising);
    check(rising > 1, $sformatf("flow %0d of pipe %0d rose only %0d times while it was read", flow, pipe, rising));
    watch_flow_done = 1;
  endtask

  task automatic start_flow_watch(int pipe, int flow);
    watch_flow = 1;
    watch_flow_done = 0;
    fork
      watch_flow_counter(pipe, flow);
    join_none
  endtask

  task automatic stop_flow_watch();
    watch_flow = 0;
    wait (watch_flow_done);
  endtask

  // Read an address that must answer SLVERR with 0
  task automatic expect_slverr(bit [19:0] address, string what);
    bit [31:0] value;
    bit [1:0] resp;
    axil.read(address, value, resp);
    check(resp == 2'b10 && value == 0, $sformatf("%s at 0x%05h answered %0d with 0x%08h, SLVERR with 0 expected",
                                                 what, address, resp, value));
  endtask

  // Over-contract counters against the model, at a quiet point because a
  // counter includes a drop only a few clocks after it. Every flow that
  // carried PE frames is read, and a spread of flows on every pipe. Each
  // counter is read twice, since a read must not clear it, and the counters
  // read must add up to the port counters of reason 8. Without the regulator
  // the whole range answers SLVERR. The values read are returned by
  // pipe * 1024 + flow.
  task automatic compare_flow_counters(string where, output longint counters[longint]);
    bit [31:0] build;
    int flows;
    bit picked[longint];
    longint flow_sum = 0;
    longint port_sum = 0;
    int nonzero = 0;
    int absent[4] = '{0, 1, 511, 1023};
    axil.read_ok(REG_BUILD, build);
    flows = int'(build[31:16]);

    // Without the regulator every flow counter answers SLVERR
    if (!build[0]) begin
      for (int pipe = 0; pipe < 4; pipe++)
        foreach (absent[k]) begin
          int flow = absent[k];
          expect_slverr(flow_over_address(pipe, flow), $sformatf("%s: flow %0d of pipe %0d, low word", where, flow,
                                                                 pipe));
          expect_slverr(flow_over_address(pipe, flow) + 4, $sformatf("%s: flow %0d of pipe %0d, high word", where,
                                                                     flow, pipe));
        end
      $display("tb_top: %s: flow counters answer SLVERR without the regulator", where);
      return;
    end
    check(flows > 0 && (flows & (flows - 1)) == 0, $sformatf("%s: BUILD shows %0d flows a pipe", where, flows));
    if (flows <= 0 || (flows & (flows - 1)) != 0) return;

    // Flows with traffic, then the first, middle, last and a spread on every pipe
    foreach (sent[tag])
      if (sent[tag].cls == 9) picked[sent[tag].pipe * 1024 + (sent[tag].flow & (flows - 1))] = 1;
    for (int pipe = 0; pipe < 4; pipe++) begin
      picked[pipe * 1024] = 1;
      picked[pipe * 1024 + flows / 2] = 1;
      picked[pipe * 1024 + flows - 1] = 1;
      for (int k = 0; k < FLOW_SAMPLES; k++) picked[pipe * 1024 + (k * 331 + pipe * 97 + 1) % flows] = 1;
    end

    // Each picked counter twice, within the model's open frames
    foreach (picked[key]) begin
      int pipe = int'(key / 1024);
      int flow = int'(key % 1024);
      longint expected = gtm_flow_over_contract(pipe, flow);
      longint open = gtm_flow_over_open(pipe, flow);
      longint value;
      longint again;
      read_flow_over(pipe, flow, value);
      read_flow_over(pipe, flow, again);
      check(value >= expected - open && value <= expected + open,
            $sformatf("%s: flow %0d of pipe %0d: %0d over contract counted, model %0d (open %0d)", where, flow, pipe,
                      value, expected, open));
      check(again == value, $sformatf("%s: flow %0d of pipe %0d read %0d, then %0d", where, flow, pipe, value, again));
      counters[key] = value;
      flow_sum += value;
      if (value != 0 || expected != 0) begin
        nonzero++;
        $display("tb_top: %s: flow %0d of pipe %0d counted %0d over contract, model %0d (open %0d)", where, flow,
                 pipe, value, expected, open);
      end
    end

    // Flows past the last answer SLVERR on every pipe
    for (int pipe = 0; pipe < 4; pipe++) begin
      expect_slverr(flow_over_address(pipe, flows), $sformatf("%s: flow %0d of pipe %0d", where, flows, pipe));
      expect_slverr(flow_over_address(pipe, flows) + 4, $sformatf("%s: flow %0d of pipe %0d, high word", where,
                                                                  flows, pipe));
    end

    // The flows read hold every over-contract drop of the ports
    for (int p = 0; p < 4; p++) begin
      longint value;
      read_drops(p, R_OVER_CONTRACT, value);
      port_sum += value;
    end
    check(flow_sum == port_sum, $sformatf("%s: flow counters read add up to %0d, port counters of reason 8 to %0d",
                                          where, flow_sum, port_sum));
    $display("tb_top: %s: %0d flow counters read on 4 pipes of %0d flows, %0d not zero, %0d over contract in all",
             where, picked.num(), flows, nonzero, flow_sum);
  endtask

  // Read the accounts in turn, as often as the control port allows. Apart
  // from the cells of frames refused on the clock of the read, a reserve
  // never exceeds its size and the shared pool never exceeds its own.
  task automatic sample_occupancy(int reserve_cells, int shared_cells, int refused_slack);
    bit [31:0] value;
    int index = 0;
    samples = 0;
    shared_peak = 0;
    foreach (reserve_peak[p]) reserve_peak[p] = 0;
    while (sampling) begin
      if (index == 4) begin
        axil.read_ok(REG_SHARED_USED, value);
        if (longint'(signed'(value)) > shared_peak) shared_peak = longint'(signed'(value));
        check(signed'(value) <= shared_cells + refused_slack,
              $sformatf("SHARED_USED %0d at clock %0d, pool %0d", signed'(value), clock, shared_cells));
      end else begin
        axil.read_ok(REG_RESERVE_USED + 20'(4 * index), value);
        if (longint'(signed'(value)) > reserve_peak[index]) reserve_peak[index] = longint'(signed'(value));
        check(signed'(value) <= reserve_cells,
              $sformatf("RESERVE_USED[%0d] %0d at clock %0d, reserve %0d", index, signed'(value), clock,
                        reserve_cells));
      end
      samples++;
      index = (index + 1) % 5;
    end
  endtask

  // With every port drained, every cell is free and every account empty
  task automatic check_buffer_idle();
    bit [31:0] value;
    longint free = 0;
    longint classes = 0;
    for (int g = 0; g < 4; g++) begin
      axil.read_ok(REG_FREE_CELLS + 20'(4 * g), value);
      free += value[15:0];
    end
    check(free == gt_pkg::BUF_CELLS, $sformatf("%0d cells free after the drain, %0d in the buffer", free,
                                               gt_pkg::BUF_CELLS));
    for (int p = 0; p < 4; p++) begin
      axil.read_ok(REG_RESERVE_USED + 20'(4 * p), value);
      check(value == 0, $sformatf("RESERVE_USED[%0d] %0d after the drain", p, signed'(value)));
      axil.read_ok(REG_RECLAIM_USED + 20'(4 * p), value);
      check(value == 0, $sformatf("RECLAIM_USED[%0d] %0d after the drain", p, signed'(value)));
      for (int c = 0; c < 8; c++) begin
        axil.read_ok(REG_CLASS_USED + 20'('h20 * p + 4 * c), value);
        classes += signed'(value);
      end
    end
    axil.read_ok(REG_SHARED_USED, value);
    check(value == 0 && classes == 0, $sformatf("SHARED_USED %0d and class use %0d after the drain", signed'(value),
                                                classes));
    axil.read_ok(REG_IN_FLIGHT, value);
    check(value == 0, $sformatf("IN_FLIGHT %0d after the drain", signed'(value)));
  endtask

  function automatic void check_ready(int pipe, longint clocks);
    $display("tb_top: pipe %0d tready low on %0d of %0d clocks with a frame waiting", pipe, ready_low[pipe], clocks);
    check(ready_low[pipe] <= clocks / 1024 + 1,
          $sformatf("pipe %0d: tready low on %0d clocks of %0d", pipe, ready_low[pipe], clocks));
  endfunction

  // Over-contract counters after the isolation traffic: the offending flow
  // counts exactly the model's drops and every other flow reads 0. Then flow
  // port drops of that flow, a binding write and frames of an unprogrammed
  // flow, which has contracts of 0, must leave its counter as it was.
  task automatic isolation_flow_counters(int pipe, int flow, int port, int n);
    longint counters[longint];
    longint after[longint];
    longint offender;
    bit [31:0] build;
    int key = pipe * 1024 + flow;
    int wrong_port = (port + 1) % 4;
    int unset_pipe = (pipe + 2) % 4;
    int unset_flow;
    int unset_key;
    int frames = 4;
    axil.read_ok(REG_BUILD, build);
    unset_flow = int'(build[31:16]) - 1;
    unset_key = unset_pipe * 1024 + unset_flow;

    // Offender above 0 and equal to the model, every other flow at 0
    compare_flow_counters("after the traffic", counters);
    offender = counters.exists(key) ? counters[key] : -1;
    check(offender > 0 && offender == gtm_flow_over_contract(pipe, flow) && gtm_flow_over_open(pipe, flow) == 0,
          $sformatf("offender flow %0d of pipe %0d counted %0d over contract, model %0d (open %0d)", flow, pipe,
                    offender, gtm_flow_over_contract(pipe, flow), gtm_flow_over_open(pipe, flow)));
    foreach (counters[k])
      if (k != key)
        check(counters[k] == 0, $sformatf("flow %0d of pipe %0d counted %0d over contract, it kept its contract",
                                          k % 1024, k / 1024, counters[k]));
    $display("tb_top: offender flow %0d of pipe %0d counted %0d over contract", flow, pipe, offender);

    // Rebind the offender to its port, send it to another port, and send an unprogrammed flow
    cfg.flow_port(pipe, flow, port);
    for (int k = 0; k < frames; k++) begin
      tb_frame stray = transit(pipe, wrong_port, pipe, 500, 1, n);
      tb_frame unset = transit(unset_pipe, 0, unset_pipe, 300, 1, n);
      stray.tag_mode = mode_of(pipe);
      stray.cls = 9;
      stray.flow = flow;
      unset.tag_mode = mode_of(unset_pipe);
      unset.cls = 9;
      unset.flow = unset_flow;
      offer(stray);
      offer(unset);
    end
    $display("tb_top: %0d frames of flow %0d of pipe %0d to port %0d, %0d of unprogrammed flow %0d of pipe %0d", frames,
             flow, pipe, wrong_port, frames, unset_flow, unset_pipe);
    wait_idle(200000);
    wait_clocks(400);
    compare_counters();
    compare_flow_counters("after flow port drops", after);
    check(after.exists(key) && after[key] == offender,
          $sformatf("offender counted %0d after flow port drops and a binding write, %0d before", after[key],
                    offender));
    check(after.exists(unset_key) && after[unset_key] == frames && gtm_flow_over_contract(unset_pipe, unset_flow) ==
          frames, $sformatf("unprogrammed flow %0d of pipe %0d counted %0d, model %0d, %0d sent", unset_flow,
                            unset_pipe, after[unset_key], gtm_flow_over_contract(unset_pipe, unset_flow), frames));
  endtask

  // Over-contract counters of flows on every pipe, in the default and the
  // layout build. Each pipe's last flow but the pipe index is bound to the
  // port of the pipe's number with a contract of three 300-byte frames a
  // cycle and sends more, also to the next port, where they are flow port
  // drops. Flow 1 of every pipe stays within a large contract. On pipe 0
  // flow 2 then sends 64-byte frames on every clock, one drop a clock, and
  // where the build has fewer than 1,024 flows, frames with the flow index
  // plus the flow count land on the same counter.
  task automatic test_flow_counters(int rounds);
    int n = 4;
    int tc = 4000;
    int length = 300;
    int flows;
    int last_flow[4];
    int dense_flow = 2;
    int dense_frames = 400;
    bit [31:0] build;
    longint counters[longint];
    base_setup(n, tc, 1, 2, 8);
    axil.read_ok(REG_BUILD, build);
    check(build[0] == 1'b1, "the flow counters need the PE regulator");
    flows = int'(build[31:16]);
    $display("tb_top: %0d flows a pipe", flows);
    for (int q = 0; q < 4; q++) begin
      last_flow[q] = flows - 1 - q;
      for (int bank = 0; bank < 2; bank++) begin
        cfg.port_window(q, bank, 1, 2, 1, 2);
        cfg.flow_contract(q, last_flow[q], bank, 3 * length, 100);
        cfg.flow_contract(q, 1, bank, 100000, 4000);
      end
      cfg.flow_port(q, last_flow[q], q);
      cfg.flow_port(q, 1, q);
      npu[q].avoid_boundaries = 1;
    end
    for (int bank = 0; bank < 2; bank++) cfg.flow_contract(0, dense_flow, bank, 600, 10);
    cfg.flow_port(0, dense_flow, 0);

    // Rounds of frames on every pipe, some to the wrong port
    for (int round = 0; round < rounds; round++) begin
      for (int q = 0; q < 4; q++) begin
        for (int k = 0; k < 8; k++) begin
          tb_frame f = transit(q, k == 7 ? (q + 1) % 4 : q, q, length, 1, n);
          f.cls = 9;
          f.flow = last_flow[q];
          if (k == 6 && flows < 1024) f.flow = last_flow[q] + flows;
          f.gap_before = 4;
          offer(f);
        end
        begin
          tb_frame f = transit(q, q, q, length, 1, n);
          f.cls = 9;
          f.flow = 1;
          offer(f);
        end
      end
      wait_idle(100000);
      wait_clocks(tc * 2 / 5);
    end

    // One frame a clock on pipe 0, mostly over contract
    for (int k = 0; k < dense_frames; k++) begin
      tb_frame f = transit(0, 0, 0, 60, 1, n);
      f.cls = 9;
      f.flow = dense_flow;
      offer(f);
    end
    wait_idle(100000);
    drain(2 * tc * 2 / 5);
    compare_flow_counters("after the drain", counters);

    // Every flow that broke its contract counted, the others not
    for (int q = 0; q < 4; q++) begin
      longint value = counters.exists(q * 1024 + last_flow[q]) ? counters[q*1024+last_flow[q]] : -1;
      check(value > 0 && value == gtm_flow_over_contract(q, last_flow[q]),
            $sformatf("flow %0d of pipe %0d counted %0d, model %0d", last_flow[q], q, value,
                      gtm_flow_over_contract(q, last_flow[q])));
      check(counters.exists(q * 1024 + 1) && counters[q*1024+1] == 0,
            $sformatf("flow 1 of pipe %0d kept its contract but counted over contract", q));
    end
    check(counters.exists(dense_flow) && counters[dense_flow] == gtm_flow_over_contract(0, dense_flow) &&
          counters[dense_flow] > dense_frames / 2,
          $sformatf("flow %0d of pipe 0 counted %0d of %0d frames, model %0d", dense_flow, counters[dense_flow],
                    dense_frames, gtm_flow_over_contract(0, dense_flow)));
    conclude();
  endtask

  // One DetNet-PE flow and one transit interface, each with a 64-byte frame
  // on every clock of its pipe for several cycles. The flow's contract and
  // look-ahead fill three cycles ahead, and the rest is over contract.
  task automatic test_pe_line_rate(int cycles);
    int n = 8;
    int tc = 4000;
    int pe_pipe = 0;
    int pe_flow = 7;
    int pe_port = 0;
    int pe_iface = 0;
    int lookahead = 3;
    int contract_bytes = 3000;
    int contract_cells = 60;
    int transit_pipe = 1;
    int transit_iface = 1;
    int transit_port = 1;
    int budget_bytes = 3000;
    int budget_cells = 60;
    longint clocks = longint'(cycles) * tc * 2 / 5;
    longint pe_placed[longint];
    longint transit_placed[longint];
    longint pe_total = 0;
    longint pe_over = 0;
    bit [31:0] build;
    base_setup(n, tc, 1, 2, 4);
    axil.read_ok(REG_BUILD, build);
    check(build[0] == 1'b1, "the PE regulator is built");
    for (int bank = 0; bank < 2; bank++) begin
      cfg.port_window(pe_port, bank, 1, 2, 1, lookahead);
      cfg.flow_contract(pe_pipe, pe_flow, bank, contract_bytes, contract_cells);
      cfg.iface(transit_iface, transit_port, bank, 1, mode_of(transit_iface), offset_of(transit_iface, transit_port, n),
                budget_bytes, budget_cells);
    end
    cfg.flow_port(pe_pipe, pe_flow, pe_port);

    // Back-to-back one-beat frames on both pipes
    for (longint k = 0; k < clocks; k++) begin
      tb_frame f = transit(pe_pipe, pe_port, pe_iface, 60, 1, n);
      f.cls = 9;
      f.flow = pe_flow;
      offer(f);
      offer(transit(transit_pipe, transit_port, transit_iface, 60, 1, n));
    end
    $display("tb_top: %0d frames of flow %0d on pipe %0d and of interface %0d on pipe %0d, one a clock", clocks,
             pe_flow, pe_pipe, transit_iface, transit_pipe);
    track_margin = 1;
    count_ready = 1;
    wait_idle(clocks * 4);
    count_ready = 0;
    check_ready(pe_pipe, clocks);
    check_ready(transit_pipe, clocks);
    drain(4 * tc * 2 / 5);
    track_margin = 0;
    check_buffer_idle();

    // Every PE frame is placed or over contract, and each count full
    foreach (sent[tag]) begin
      int id = sent[tag].model_id;
      if (sent[tag].cls != 9) continue;
      pe_total++;
      if (gtm_verdict(id, V_DROP) == R_OVER_CONTRACT) pe_over++;
      else check(gtm_verdict(id, V_DROP) == 0, $sformatf("PE frame %0d dropped with reason %0d", id,
                                                         gtm_verdict(id, V_DROP)));
    end
    $display("tb_top: flow sent %0d frames, %0d over contract", pe_total, pe_over);
    check(pe_over > pe_total / 2, "most of the flow's frames are over contract");
    placed_by_count(9, pe_pipe, pe_flow, 0, pe_port, pe_placed);
    placed_by_count(8, transit_pipe, 0, transit_iface, transit_port, transit_placed);
    check_filled("PE flow", pe_placed, contract_bytes, cycles + lookahead - 1);
    check_filled("transit interface", transit_placed, budget_bytes, cycles - 1);
    if (departed_flow_bytes.exists(pe_pipe * 1024 + pe_flow))
      check_departed("PE flow", pe_placed, departed_flow_bytes[pe_pipe*1024+pe_flow]);
    else fail_check("no frame of the PE flow left");
    if (departed_bytes.exists(transit_iface))
      check_departed("transit interface", transit_placed, departed_bytes[transit_iface][transit_port]);
    else fail_check("no frame of the transit interface left");
    begin
      int admitted;
      check(lost_detnet(admitted) == 0 && admitted > 0, "admitted DetNet frames all left");
    end

    // The flow's over-contract counter holds its drops
    begin
      longint counters[longint];
      compare_flow_counters("after the drain", counters);
      check(counters.exists(pe_pipe * 1024 + pe_flow) && counters[pe_pipe*1024+pe_flow] > 0,
            $sformatf("flow %0d of pipe %0d counted no over-contract drop", pe_flow, pe_pipe));
    end
    conclude();
  endtask

  // An interface bound to pipe 1 sends on pipe 1 and on pipe 3, in every
  // class. Its frames on pipe 3 are wrong pipe, and its budget sees only
  // pipe 1, which fills it exactly.
  task automatic test_wrong_pipe(int rounds);
    int n = 4;
    int tc = 4000;
    int iface = 5;
    int bound = 1;
    int other = 3;
    int port = 2;
    int flow = 9;
    int length = 500;
    int per_round = 8;
    int wrong_sent[4];
    int right_sent = 0;
    int wrong_total = 0;
    longint value;
    bit [31:0] build;
    base_setup(n, tc, 1, 2, 8);
    axil.read_ok(REG_BUILD, build);
    for (int bank = 0; bank < 2; bank++) begin
      for (int p = 0; p < 4; p++)
        cfg.iface(iface, p, bank, 1, mode_of(iface), offset_of(iface, p, n), per_round * length, 16383);
      if (build[0]) begin
        cfg.flow_contract(bound, flow, bank, 100000, 4000);
        cfg.flow_contract(other, flow, bank, 100000, 4000);
      end
    end
    if (build[0]) begin
      cfg.flow_port(bound, flow, port);
      cfg.flow_port(other, flow, port);
    end
    for (int i = 0; i < 4; i++) npu[i].avoid_boundaries = 1;

    // Each round starts early in a cycle of the port and targets d = 2
    for (int round = 0; round < rounds; round++) begin
      wait_cycle(port, round % n);
      for (int k = 0; k < per_round; k++) begin
        tb_frame right = transit(bound, port, iface, length, 2, n);
        tb_frame wrong = transit(other, port, iface, length, 2, n);
        right.gap_before = 2;
        wrong.gap_before = 2;
        offer(right);
        offer(wrong);
        right_sent++;
        wrong_sent[port]++;
      end

      // A wrong-pipe frame that would also be late keeps the wrong-pipe reason
      begin
        tb_frame late = transit(other, port, iface, 200, 0, n);
        offer(late);
        wrong_sent[port]++;
      end

      // Best effort and PE of the same interface, and of interface 7, which is bound to pipe 3
      for (int k = 0; k < 2; k++) begin
        tb_frame be_right = best_effort(bound, (port + k) % 4, k + 2, 300);
        tb_frame be_wrong = best_effort(other, (port + k) % 4, k + 2, 300);
        tb_frame pe_right = transit(bound, port, iface, 300, 1, n);
        tb_frame pe_wrong = transit(other, port, iface, 300, 1, n);
        tb_frame native = transit(other, (port + k) % 4, 7, 300, 1, n);
        be_right.iface = iface;
        be_wrong.iface = iface;
        pe_right.cls = 9;
        pe_wrong.cls = 9;
        pe_right.flow = flow;
        pe_wrong.flow = flow;
        offer(be_right);
        offer(be_wrong);
        offer(pe_right);
        offer(pe_wrong);
        offer(native);
        wrong_sent[be_wrong.port]++;
        if (build[0]) wrong_sent[port]++;
        right_sent += build[0] ? 3 : 2;
      end
      wait_idle(4000);
    end
    drain(4 * tc * 2 / 5);
    check_buffer_idle();

    // Frame by frame: the other pipe's frames of the interface are wrong pipe,
    // the rest leave, and without the regulator the parser drops PE frames first
    foreach (sent[tag]) begin
      tb_frame f = sent[tag];
      int id = f.model_id;
      bit wrong = f.iface == iface && f.pipe == other;
      if (f.cls == 9 && !build[0]) begin
        check(gtm_verdict(id, V_DROP) == 6, $sformatf("PE frame %0d without the regulator: reason %0d", id,
                                                      gtm_verdict(id, V_DROP)));
      end else if (wrong) begin
        wrong_total++;
        check(gtm_verdict(id, V_DROP) == R_WRONG_PIPE,
              $sformatf("frame %0d of interface %0d on pipe %0d (class %0d): reason %0d, wrong pipe expected", id,
                        iface, other, f.cls, gtm_verdict(id, V_DROP)));
      end else begin
        check(gtm_verdict(id, V_DROP) == 0 && gtm_verdict(id, V_FATE) == 1,
              $sformatf("frame %0d on pipe %0d (interface %0d, class %0d): reason %0d, fate %0d", id, f.pipe,
                        f.iface, f.cls, gtm_verdict(id, V_DROP), gtm_verdict(id, V_FATE)));
      end
    end
    $display("tb_top: %0d frames on the wrong pipe, %0d on the right ones", wrong_total, right_sent);

    // The counters count exactly the frames sent on the wrong pipe
    for (int p = 0; p < 4; p++) begin
      read_drops(p, R_WRONG_PIPE, value);
      check(value == wrong_sent[p], $sformatf("port %0d: %0d wrong-pipe drops counted, %0d sent", p, value,
                                              wrong_sent[p]));
    end
    for (int k = 0; k < 3; k++) begin
      axil.read64(REG_IF_COUNTERS + 20'('h80 * iface + 'h20 * port + 8 * k), value);
      check(value == 0, $sformatf("interface %0d port %0d counter %0d reads %0d", iface, port, k, value));
    end

    // Wrong-pipe PE frames are not over contract, and without the regulator the counters are absent
    begin
      longint counters[longint];
      compare_flow_counters("after the drain", counters);
      if (build[0]) begin
        check(counters.exists(other * 1024 + flow) && counters[other*1024+flow] == 0,
              $sformatf("flow %0d of pipe %0d counted wrong-pipe frames as over contract", flow, other));
      end
    end
    conclude();
  endtask

  // Poll PORT_STATUS of every port until each shows the new bank, and note
  // the clock of the last poll that still showed the old one
  task automatic watch_swap(output longint before_swap[4], output longint after_swap[4]);
    bit [3:0] seen = 0;
    bit [31:0] status;
    longint start = clock;
    while (seen != 4'hF && clock - start < 20000) begin
      for (int p = 0; p < 4; p++) begin
        longint sampled;
        if (seen[p]) continue;
        sampled = clock;
        axil.read_ok(REG_SWAP + 20'(32 * p + 8), status);
        if (status[1]) begin
          seen[p] = 1;
          after_swap[p] = clock;
        end else begin
          before_swap[p] = clock;
        end
      end
    end
    check(seen == 4'hF, $sformatf("ports 0x%0h never showed the new bank", ~seen));
  endtask

  // N from 4 to 5 at a bank swap with every cycle queue of every port
  // occupied on the swap clock. The ending cycle is overfilled so that its
  // queue still holds frames at the boundary, and the next three cycles get
  // frames before it.
  task automatic test_swap_occupied(int frames);
    int tc = 4000;
    longint k_now;
    longint k_swap;
    longint target;
    longint before_swap[4];
    longint after_swap[4];
    longint left_before[4];
    longint left_after[4];
    longint peak_before[4];
    longint peak_after[4];
    bit [31:0] irq_status;
    bit [31:0] status;
    base_setup(4, tc, 1, 3, 8);
    for (int p = 0; p < 4; p++) begin
      cfg.port_cycle(p, 1, 5, tc, 0);
      cfg.port_window(p, 1, 1, 3, 1, 3);
      for (int f = 0; f < 8; f++) cfg.iface(f, p, 1, 1, mode_of(f), offset_of(f, p, 5), 24'hFFFFFF, 16383);
    end
    for (int i = 0; i < 4; i++) npu[i].avoid_boundaries = 1;

    // Swap where both ID sequences restart at 0, at least eight cycles ahead
    k_now = longint'(ptp.ns) / tc;
    k_swap = (k_now / 20 + 1) * 20;
    if (k_swap - k_now < 8) k_swap += 20;
    target = gtm_bcount(0) + (k_swap - k_now);
    $display("tb_top: swap to N = 5 armed for count %0d (cycle %0d)", target, k_swap);
    for (int p = 0; p < 4; p++) cfg.swap(p, target);

    // Background backlog, sent before the overfill
    while (gtm_bcount(0) < target - 7) @(posedge clk);
    offer_backlog(frames / 2, 4, 1, 3);

    // Overfill the last cycle before the swap, from the two cycles before it
    wait_idle(8000);
    while (gtm_bcount(0) < target - 3) @(posedge clk);
    check(gtm_bcount(0) == target - 3, "background backlog sent before the overfill");
    wait_clocks(100);
    for (int k = 0; k < 40; k++) begin
      tb_frame f = transit(k % 4, (k / 4) % 4, k % 4 + 4 * ((k / 16) % 2), 1514, 2, 4);
      offer(f);
    end
    while (gtm_bcount(0) < target - 2) @(posedge clk);
    wait_clocks(100);
    for (int k = 0; k < 144; k++) begin
      tb_frame f = transit(k % 4, (k / 4) % 4, k % 4 + 4 * ((k / 16) % 2), 1514, 1, 4);
      offer(f);
    end

    // In the last cycle, frames for the three cycles after the swap
    while (gtm_bcount(0) < target - 1) @(posedge clk);
    wait_clocks(100);
    axil.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    for (int p = 0; p < 4; p++) axil.read64(REG_PEAKS + 20'('h40 * p + 8 * 3), peak_before[p]);
    for (int k = 0; k < 48; k++) begin
      tb_frame f = transit(k % 4, (k / 4) % 4, k % 4, 300, 1 + (k / 16), 4);
      offer(f);
    end
    wait_idle(2000);

    // Boundary drops just before and just after the swap, and the swap clock of each port
    while (!(gtm_bcount(0) == target - 1 && !gtm_quiet(0, clock + 300, 300))) @(posedge clk);
    for (int p = 0; p < 4; p++) read_drops(p, R_BOUNDARY, left_before[p]);
    watch_swap(before_swap, after_swap);
    wait_clocks(200);
    for (int p = 0; p < 4; p++) read_drops(p, R_BOUNDARY, left_after[p]);
    for (int p = 0; p < 4; p++) axil.read64(REG_PEAKS + 20'('h40 * p + 8 * 3), peak_after[p]);
    for (int p = 0; p < 4; p++)
      $display("tb_top: port %0d swapped between clocks %0d and %0d, %0d frames left at the boundary, queue 3 peak %0d cells",
               p, before_swap[p], after_swap[p], left_after[p] - left_before[p], peak_after[p]);
    axil.read_ok(REG_IRQ_STATUS, irq_status);
    check(irq_status[7:4] == 4'hF, $sformatf("IRQ_STATUS 0x%08h: not every port reported its swap", irq_status));
    check(irq_status[3:0] == 4'h0, $sformatf("IRQ_STATUS 0x%08h: a swap broke the cycle sequence", irq_status));

    // Traffic under N = 5
    wait_clocks(200);
    for (int p = 0; p < 4; p++) grid_n[p] = 5;
    offer_backlog(frames / 2, 5, 1, 3);
    drain(8 * tc * 2 / 5);
    check_buffer_idle();

    // Queue 3 held frames at the boundary, queues 0 to 2 held frames enqueued
    // before the swap clock that left in their cycles after it
    for (int p = 0; p < 4; p++) begin
      int held[4];
      check(left_after[p] > left_before[p], $sformatf("port %0d: queue 3 was empty at the swap boundary", p));
      check(peak_after[p] >= left_after[p] - left_before[p],
            $sformatf("port %0d: queue 3 peaked at %0d cells with %0d frames left at the swap", p, peak_after[p],
                      left_after[p] - left_before[p]));
      foreach (sent[tag]) begin
        tb_frame f = sent[tag];
        int id = f.model_id;
        longint b;
        if (f.port != p || id < 0 || gtm_verdict(id, V_DROP) != 0 || gtm_verdict(id, V_DETNET) == 0) continue;
        if (f.last_clock + ENQUEUE_CLOCKS >= before_swap[p]) continue;
        b = gtm_verdict(id, V_TARGET_B);
        if (b >= target && b <= target + 2 && gtm_verdict(id, V_FATE) == 1) held[b-target]++;
        if (b == target - 1 && gtm_verdict(id, V_FATE) != 1) held[3]++;
      end
      $display("tb_top: port %0d held %0d, %0d, %0d and %0d frames in queues 0 to 3 at the swap", p, held[0],
               held[1], held[2], held[3]);
      for (int j = 0; j < 4; j++)
        check(held[j] > 0, $sformatf("port %0d: cycle queue %0d empty at the swap clock", p, j));
      axil.read_ok(REG_SWAP + 20'(32 * p + 8), status);
      check(status[1] == 1'b1 && status[11:8] == 4'd5, $sformatf("port %0d status 0x%08h after the swap", p,
                                                                  status));
    end
    conclude();
  endtask

  // Transit, PE and best effort to every port, with flows bound per pipe
  task automatic offer_mixed(int frames, int n, int max_length, int flow);
    for (int k = 0; k < frames; k++) begin
      int pipe = k % 4;
      int port = rng.below(4);
      int kind = rng.below(10);
      int length = builder.length(max_length);
      tb_frame f;
      if (kind < 4) begin
        f = transit(pipe, port, pipe + 4 * rng.below(2), length, rng.range(1, 3), n);
      end else if (kind < 6) begin
        f = transit(pipe, pipe, pipe, length, 1, n);
        f.cls = 9;
        f.flow = flow;
      end else begin
        f = best_effort(pipe, port, rng.below(8), length);
      end
      f.gap_before = rng.range(0, 20);
      offer(f);
    end
  endtask

  task automatic setup_flows(int flow, int bytes, int cells);
    for (int pipe = 0; pipe < 4; pipe++) begin
      for (int bank = 0; bank < 2; bank++) cfg.flow_contract(pipe, flow, bank, bytes, cells);
      cfg.flow_port(pipe, flow, pipe);
    end
  endtask

  // Forget what the last run programmed, after a reset
  function automatic void forget_setup();
    cfg.alpha_word = 0;
    foreach (cfg.iface_pipe_word[k]) cfg.iface_pipe_word[k] = 0;
    for (int i = 0; i < 4; i++) used_ifaces[i] = 0;
    departed_bytes.delete();
    departed_flow_bytes.delete();
  endfunction

  // Reset with DetNet queued, PE frames in regulation and frames half
  // through ingress and egress, then a flow table write presented on the
  // first clock after reset, which must wait for initialization
  task automatic test_reset_detnet(int frames);
    int flow = 3;
    int queued = 0;
    longint start;
    longint first;
    bit aw_taken;
    bit w_taken;
    bit [31:0] value;
    bit [19:0] contract = REG_FLOW_TABLE + 20'(2 * 'h10000 + flow * 8);
    base_setup(4, 4000, 1, 3, 8);
    setup_flows(flow, 200000, 8000);
    offer_mixed(frames, 4, 9212, flow);
    wait_clocks(4000);

    // Wait for a frame half through a pipe and another half through a port
    start = clock;
    forever begin
      bit in_pipe = 0;
      bit in_port = 0;
      for (int i = 0; i < 4; i++) begin
        in_pipe |= s_vif[i].tvalid && !s_vif[i].tlast && npu[i].beat > 0;
        in_port |= m_vif[i].tvalid && !m_vif[i].tlast && mac[i].in_frame;
      end
      if (in_pipe && in_port) break;
      if (clock - start > 40000) begin
        fail_check("no frame was half through a pipe and a port together");
        break;
      end
      @(negedge clk);
    end
    foreach (sent[tag]) begin
      int id = sent[tag].model_id;
      if (id >= 0 && gtm_verdict(id, V_DETNET) != 0 && gtm_verdict(id, V_DROP) == 0 && gtm_verdict(id, V_FATE) == 0)
        queued++;
    end
    $display("tb_top: reset at clock %0d with %0d DetNet frames queued", clock, queued);
    check(queued > 0, "DetNet frames queued at the reset");

    // Reset, and a fresh model
    bus_quiet_in_reset = 1;
    running = 0;
    rst_n = 0;
    for (int i = 0; i < 4; i++) npu[i].flush();
    for (int p = 0; p < 4; p++) mac[p].abandon();
    quiet_buses();
    sent.delete();
    gtm_reset();
    model_errors = 0;
    set_model_assumptions();
    forget_setup();
    wait_clocks(16);

    // Contract word 1 presented on the falling edge that ends reset
    @(negedge clk);
    rst_n = 1;
    set_window_phase();
    first = clock + 1;
    axil_bus.awaddr = contract + 4;
    axil_bus.awvalid = 1;
    axil_bus.wdata = 32'h0001_2345;
    axil_bus.wstrb = 4'hF;
    axil_bus.wvalid = 1;
    axil_bus.bready = 1;
    aw_taken = 0;
    w_taken = 0;
    while (!(aw_taken && w_taken) && clock - first < 100) begin
      @(posedge clk);
      if (axil_bus.awready) aw_taken = 1;
      if (axil_bus.wready) w_taken = 1;
      if (clock == first)
        check(aw_taken && w_taken, "flow table write not taken on the first clock after reset");
      @(negedge clk);
      if (aw_taken) axil_bus.awvalid = 0;
      if (w_taken) axil_bus.wvalid = 0;
    end
    while (!axil_bus.bvalid && clock - first < 20000) @(posedge clk);
    check(axil_bus.bvalid && axil_bus.bresp == 2'b00, "flow table write on the first clock answered");
    $display("tb_top: flow table write on the first clock after reset answered after %0d clocks", clock - first);
    @(negedge clk);
    axil_bus.bready = 0;
    bus_quiet_in_reset = 0;
    axil.read_ok(REG_INIT_STATUS, value);
    check(value[0] == 1'b1, "flow table write answered before initialization ended");
    axil.read_ok(contract + 4, value);
    check(value == 32'h0001_2345, $sformatf("byte contract written on the first clock reads 0x%08h", value));
    axil.read_ok(contract, value);
    check(value == 0, $sformatf("cell contract from the reset staging register reads 0x%08h", value));
    axil.read_ok(REG_PORT_ENABLE, value);
    check(value == 0, "ports disabled after reset");

    // Traffic again against the fresh model
    running = 1;
    last_progress = clock;
    base_setup(4, 4000, 1, 3, 8);
    setup_flows(flow, 200000, 8000);
    offer_mixed(frames, 4, 9212, flow);
    drain(6 * 4000 * 2 / 5);
    check_buffer_idle();
    conclude();
  endtask

  // Best effort exhausting the shared pool from all four pipes while DetNet
  // runs at half of every port within budgets from the reserve rule
  task automatic test_pool_exhaust(int cycles);
    int n = 4;
    int tc = 10000;
    int dmax = 2;
    int reserve = 2000;
    int shared = 16384 - 4 * reserve;
    int lead_cells = (LEAD_NS * 100 + 671) / 672;
    int cell_budget = (reserve - lead_cells) / (dmax + 1) / 4;
    int half_port = tc * 125 / 10 / 2 / 4;
    int byte_budget = half_port * 6 / 5;
    int alpha_code[8] = '{9, 9, 9, 9, 9, 8, 6, 3};
    int refused_cells = (1514 + 63) / 64 / 4 + 1;
    longint per_clock_milli = longint'(half_port) * 1080 / (tc * 2 / 5);
    longint credit_milli[4][4];
    int next_length[4][4];
    longint detnet_bytes_start[4];
    longint detnet_frames_start[4];
    longint clock_start;
    longint span_ps;
    longint pool_full = 0;
    longint class_full = 0;
    longint pool_open = 0;
    longint class_open = 0;
    longint pool_full_seen = 0;
    longint class_full_seen = 0;
    bit feeding = 1;
    int lost;
    int admitted;
    base_setup(n, tc, 1, dmax, 4);
    cfg.shared(shared);
    for (int c = 0; c < 8; c++) cfg.alpha(c, alpha_code[c]);
    for (int f = 0; f < 4; f++)
      for (int p = 0; p < 4; p++)
        for (int bank = 0; bank < 2; bank++)
          cfg.iface(f, p, bank, 1, mode_of(f), offset_of(f, p, n), byte_budget, cell_budget);
    $display("tb_top: reserve %0d cells a port, shared pool %0d, budget %0d bytes and %0d cells per interface and cycle",
             reserve, shared, byte_budget, cell_budget);
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end
    for (int i = 0; i < 4; i++)
      for (int p = 0; p < 4; p++) next_length[i][p] = builder.length(9212);
    track_margin = 1;

    // DetNet paced at 54 % of each port, best effort whenever a pipe runs short
    fork
      while (feeding) begin
        for (int pipe = 0; pipe < 4; pipe++) begin
          for (int p = 0; p < 4; p++) begin
            credit_milli[pipe][p] += per_clock_milli;
            if (credit_milli[pipe][p] >= longint'(next_length[pipe][p]) * 1000) begin
              tb_frame f = transit(pipe, p, pipe, next_length[pipe][p], 1 + (pipe + p) % dmax, n);
              offer(f);
              credit_milli[pipe][p] -= longint'(next_length[pipe][p]) * 1000;
              next_length[pipe][p] = builder.length(9212);
            end
          end
          if (npu[pipe].queue.size() < 2) offer(best_effort(pipe, rng.below(4), rng.below(8), rng.range(60, 1514)));
        end
        @(posedge clk);
      end
    join_none
    sampling = 1;
    fork
      sample_occupancy(reserve, shared, 4 * refused_cells);
    join_none
    wait_clocks(2 * tc * 2 / 5);
    for (int p = 0; p < 4; p++) begin
      detnet_bytes_start[p] = gtm_sent_bytes(p, 0);
      detnet_frames_start[p] = gtm_sent_frames(p, 0);
    end
    clock_start = clock;
    wait_clocks(longint'(cycles) * tc * 2 / 5);
    span_ps = (clock - clock_start) * CLOCK_PS;
    for (int p = 0; p < 4; p++) begin
      longint wire_bytes = gtm_sent_bytes(p, 0) - detnet_bytes_start[p] + OVERHEAD * (gtm_sent_frames(p, 0) -
                                                                                 detnet_frames_start[p]);
      longint detnet_ppm = wire_bytes * 80 * 1000000 / span_ps;
      $display("tb_top: port %0d DetNet sent %0d ppm of the wire time", p, detnet_ppm);
      check(detnet_ppm >= 500000, $sformatf("port %0d carried DetNet on only %0d ppm of the wire time", p,
                                            detnet_ppm));
    end
    feeding = 0;
    wait_idle(2000000);
    sampling = 0;
    wait fork;
    $display("tb_top: %0d occupancy samples, peak shared use %0d of %0d, peak reserve use %0d %0d %0d %0d of %0d",
             samples, shared_peak, shared, reserve_peak[0], reserve_peak[1], reserve_peak[2], reserve_peak[3],
             reserve);
    check(samples > 1000, "occupancy sampled too rarely");
    check(shared_peak * 100 >= longint'(shared) * 95, $sformatf("shared use peaked at %0d of %0d", shared_peak,
                                                                shared));
    wait_clocks(longint'(dmax + 2) * tc * 2 / 5);
    lost = lost_detnet(admitted);
    $display("tb_top: %0d admitted DetNet frames, %0d lost, worst margin %0d ns", admitted, lost, worst_margin_ns);
    check(lost == 0 && admitted > 0, $sformatf("%0d of %0d admitted DetNet frames lost", lost, admitted));

    // The pool holds about 2 MiB of best effort, which takes 50 us to leave
    drain(60000);
    track_margin = 0;
    check_buffer_idle();

    // Refusals by reason: the counters were compared with the model, which
    // leaves open every admission near a limit, so the block's own counts
    // must also show both best-effort reasons and no full reserve
    for (int p = 0; p < 4; p++) begin
      longint value;
      longint pool_port;
      longint class_port;
      longint be_sent;
      longint be_in = 0;
      foreach (sent[tag])
        if (sent[tag].cls < 8 && sent[tag].port == p && sent[tag].model_id >= 0) be_in++;
      read_drops(p, R_POOL_FULL, pool_port);
      read_drops(p, R_CLASS_THRESHOLD, class_port);
      axil.read64(REG_SENT + 20'('h40 * p + 'h10 * 2), be_sent);
      pool_full_seen += pool_port;
      class_full_seen += class_port;

      // Every best-effort frame left or was refused for one of the two best-effort reasons
      check(be_in == be_sent + pool_port + class_port,
            $sformatf("port %0d: %0d best-effort frames in, %0d sent, %0d pool full, %0d over a class threshold", p,
                      be_in, be_sent, pool_port, class_port));
      pool_full += gtm_drops(p, R_POOL_FULL);
      class_full += gtm_drops(p, R_CLASS_THRESHOLD);
      pool_open += gtm_drops_open(p, R_POOL_FULL);
      class_open += gtm_drops_open(p, R_CLASS_THRESHOLD);
      read_drops(p, R_RESERVE_FULL, value);
      check(value == 0 && gtm_drops(p, R_RESERVE_FULL) == 0,
            $sformatf("port %0d: %0d DetNet frames refused as reserve full, model %0d", p, value,
                      gtm_drops(p, R_RESERVE_FULL)));
    end
    $display("tb_top: pool full counted %0d, model %0d with %0d open; class threshold counted %0d, model %0d with %0d open",
             pool_full_seen, pool_full, pool_open, class_full_seen, class_full, class_open);
    check(pool_full_seen > 0, "no best-effort frame was refused as pool full");
    check(class_full_seen > 0, "no best-effort frame was refused at a class threshold");
    conclude();
  endtask

  // Everything at once: all pipes, transit, PE and best effort, frames of
  // 64 to 9,216 bytes, MAC backpressure, PTP steps, a swap and a reset
  task automatic setup_random(int n, int tc, int flow, int contract_bytes);
    base_setup(n, tc, 1, 3, 24);

    // +EGRESS_PAGE=1 takes the guard and allowance of the egress page
    begin
      int egress_page = 0;
      void'($value$plusargs("EGRESS_PAGE=%d", egress_page));
      if (egress_page != 0) egress_spec();
    end
    setup_flows(flow, contract_bytes, 400);
    for (int c = 0; c < 8; c++) cfg.alpha(c, 4 + c % 6);
    for (int p = 0; p < 4; p++) begin
      cfg.port_window(p, 1, 1, 2, 1, 2);
      cfg.port_boundary(p, 1, 1, 5, 0, 0);
      for (int c = 0; c < 8; c++) cfg.quantum(p, 1, c, 1536 * (8 - c));
      mac[p].fifo_limit = 4 * 128;
      mac[p].stall_percent = 20;
    end
  endtask

  task automatic offer_random(int frames, int n, int flow);
    for (int k = 0; k < frames; k++) begin
      int pipe = k % 4;
      int port = rng.below(4);
      int kind = rng.below(10);
      int length = builder.length(9212);
      tb_frame f;
      if (kind < 4) begin
        f = transit(pipe, port, pipe + 4 * rng.below(6), length, rng.range(1, 3), n);
      end else if (kind < 6) begin
        f = transit(pipe, pipe, pipe, length, 1, n);
        f.cls = 9;
        f.flow = flow;
      end else begin
        f = best_effort(pipe, port, rng.below(8), length);
      end
      f.gap_before = rng.range(0, (length + 63) / 64 * 2);
      offer(f);
    end
  endtask

  task automatic test_long_random(int frames);
    int n = 8;
    int tc = 4000;
    int flow = 11;
    int first_part = frames / 4;
    int contract_bytes = 8000;
    longint flow_bytes[4][longint];
    longint cells = 0;
    longint target;
    setup_random(n, tc, flow, contract_bytes);
    track_margin = 1;
    margins_only = 1;

    // First part with a forward step in mid-cycle
    $display("tb_top: first part, %0d frames", first_part);
    offer_random(first_part, n, flow);
    wait_clocks(6000);
    wait_phase(30);
    ptp_jump(tc / 2);
    wait_clocks(6000);

    // Reset in mid-traffic, then a fresh model
    $display("tb_top: reset in mid-traffic at clock %0d", clock);
    bus_quiet_in_reset = 1;
    running = 0;
    rst_n = 0;
    for (int i = 0; i < 4; i++) npu[i].flush();
    for (int p = 0; p < 4; p++) mac[p].abandon();
    quiet_buses();
    sent.delete();
    gtm_reset();
    model_errors = 0;
    set_model_assumptions();
    forget_setup();
    wait_clocks(16);
    @(negedge clk);
    rst_n = 1;
    set_window_phase();
    wait_clocks(2);
    bus_quiet_in_reset = 0;
    running = 1;
    last_progress = clock;
    setup_random(n, tc, flow, contract_bytes);

    // Second part, long enough to wrap every free list, with a swap and two steps
    $display("tb_top: second part, %0d frames", frames - first_part);
    offer_random(frames - first_part, n, flow);
    wait_clocks(20000);
    target = gtm_bcount(0) + 4;
    for (int p = 0; p < 4; p++) cfg.swap(p, target);
    margin_skip_b = target;
    $display("tb_top: swap armed for count %0d", target);
    wait_clocks(20000);
    wait_phase(60);
    ptp_jump(-tc / 2);
    wait_clocks(20000);
    wait_phase(20);
    ptp_jump(tc / 4);
    wait_idle(4000000);
    drain(6 * tc * 2 / 5);
    check_buffer_idle();

    // The second part alone stored more cells than the buffer holds, and no
    // flow got more than its contract out in one cycle
    foreach (sent[tag]) begin
      tb_frame f = sent[tag];
      int id = f.model_id;
      if (id >= 0 && gtm_verdict(id, V_DROP) == 0) cells += gtm_verdict(id, V_CELLS);
      if (id >= 0 && f.cls == 9 && gtm_verdict(id, V_FATE) == 1 && gtm_verdict(id, V_DETNET) != 0) begin
        longint target = gtm_verdict(id, V_TARGET_B);
        flow_bytes[f.pipe][target] += f.length();
      end
    end
    for (int pipe = 0; pipe < 4; pipe++) begin
      check(flow_bytes[pipe].num() > 0, $sformatf("no frame of the flow of pipe %0d left", pipe));
      foreach (flow_bytes[pipe][b])
        check(flow_bytes[pipe][b] <= contract_bytes,
              $sformatf("flow %0d of pipe %0d sent %0d bytes in count %0d, contract %0d", flow, pipe,
                        flow_bytes[pipe][b], b, contract_bytes));
    end
    $display("tb_top: %0d frames in both parts, %0d cells admitted after the reset", frames, cells);
    check(frames > 16384 && cells > 16384, "the free lists wrapped");
    begin
      bit [31:0] status;
      for (int p = 0; p < 4; p++) begin
        axil.read_ok(REG_SWAP + 20'(32 * p + 8), status);
        check(status[1] == 1'b1, $sformatf("port %0d status 0x%08h after the swap", p, status));
      end
    end
    report_margins();
    conclude();
  endtask

  // Egress cases of the early commit and the departure check, on port 0 (and
  // port 1 for the swap), Tc = 10 us, window [1, 1], guard and allowance of
  // the egress page. DetNet for a chosen cycle goes in on pipes 0 and 1,
  // best effort on pipes 2 and 3.
  bit be_feeding;

  task automatic early_setup(int n);
    base_setup(n, 10000, 1, 1, 24);
    egress_spec();
    for (int c = 0; c < 8; c++) cfg.alpha(c, 3);
    gtm_set(F_BE_OPEN, 0, 0, 1);
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end
    track_margin = 1;
  endtask

  // Keep the ports of the mask busy with best effort from pipes 2 and 3
  task automatic feed_best_effort(bit [3:0] ports);
    be_feeding = 1;
    fork
      while (be_feeding) begin
        for (int pipe = 2; pipe < 4; pipe++) begin
          if (npu[pipe].queue.size() < 2) begin
            int port = rng.below(4);
            while (!ports[port]) port = rng.below(4);
            offer(best_effort(pipe, port, rng.below(8), rng.range(60, 1514)));
          end
        end
        @(posedge clk);
      end
    join_none
  endtask

  // DetNet frames for the port's next cycle on interfaces iface and iface + 1 (pipes 0 and 1)
  task automatic offer_next_cycle(int port, int count, int length, int iface, int n);
    for (int k = 0; k < count; k++) offer(transit(k % 2, port, iface + k % 2, length, 1, n));
  endtask

  // Node time of a port's next boundary, and a wait until ns_before it
  function automatic longint next_boundary_ns(int port);
    return gtm_boundary_ns(port, gtm_bcount(port)) + grid_tc[port];
  endfunction

  task automatic wait_before_boundary(int port, longint ns_before);
    while (longint'(ptp.ns) < next_boundary_ns(port) - ns_before) @(posedge clk);
  endtask

  // DetNet frames of a port and count, and how many of them left
  function automatic int frames_of(int port, longint b, output int departed);
    int count = 0;
    departed = 0;
    foreach (sent[tag]) begin
      int id = sent[tag].model_id;
      if (id < 0 || sent[tag].port != port || sent[tag].cls != 8) continue;
      if (gtm_verdict(id, V_DROP) != 0 || gtm_verdict(id, V_TARGET_B) != b) continue;
      count++;
      if (gtm_verdict(id, V_FATE) == 1) departed++;
    end
    return count;
  endfunction

  // Drain and end. The model reports every DetNet frame that had to leave and did not.
  task automatic finish_early_case();
    be_feeding = 0;
    wait_idle(2000000);
    wait_clocks(3 * 4000);
    report_margins();
    track_margin = 0;
    finish_test(100);
  endtask

  // Design review case 23: 78 DetNet frames of 1,518 bytes fill a cycle
  // of port 0 back to back. The MAC holds tready low in front of the frame
  // ahead of the last one until the last one could end no earlier than 40 ns
  // past the boundary less the guard. The frame ahead still leaves inside
  // the cycle, and the last one must be dropped at departure and counted as
  // left at the boundary.
  task automatic test_mac_stall_last_detnet();
    int count = 78;
    int length = 1514;
    longint b;
    longint drops_before;
    longint drops_after;
    int offered;
    int departed;
    early_setup(4);
    wait_phase(5);
    b = gtm_bcount(0) + 1;
    for (int k = 0; k < count; k++) offer(transit(k % 4, 0, k % 4, length, 1, 4));
    stall_port = 0;
    stall_b = b;
    stall_after = count - 2;
    stall_length = length;
    read_drops(0, R_BOUNDARY, drops_before);
    while (gtm_bcount(0) < b + 2) @(posedge clk);
    wait_clocks(400);
    read_drops(0, R_BOUNDARY, drops_after);
    offered = frames_of(0, b, departed);
    $display("tb_top: count %0d: %0d DetNet frames, %0d left, %0d boundary drops", b, offered, departed,
             drops_after - drops_before);
    check(stall_seen >= stall_after && stall_clocks > 0, "the MAC never stalled in front of the last frames");
    check(offered == count, $sformatf("%0d of %0d DetNet frames admitted for count %0d", offered, count, b));
    check(departed == count - 1, $sformatf("%0d DetNet frames of count %0d left, %0d expected", departed, b,
                                           count - 1));
    check(drops_after - drops_before == 1,
          $sformatf("%0d boundary drops counted on port 0, 1 expected", drops_after - drops_before));
    stall_port = -1;
    finish_early_case();
  endtask

  // Design review case 24: a PTP step of half a cycle 40 ns before a
  // boundary, after the first frames of the next cycle queue were committed
  // early, with the cycle before it overfilled with DetNet and best effort
  // on the port. Every DetNet frame of the next cycle must leave in it.
  task automatic test_ptp_step_early(int direction);
    longint b;
    int offered;
    int departed;
    early_setup(4);
    feed_best_effort(4'b0001);
    wait_clocks(2 * 4000);
    wait_phase(5);
    b = gtm_bcount(0) + 1;
    offer_next_cycle(0, 130, 1000, 0, 4);
    while (gtm_bcount(0) < b) @(posedge clk);
    wait_phase(5);
    offer_next_cycle(0, 20, 500, 0, 4);
    wait_before_boundary(0, 40);
    $display("tb_top: step %0d ns 40 ns before count %0d", direction * 5000, b + 1);
    ptp_jump(direction * 5000);
    wait_clocks(3 * 4000);
    offered = frames_of(0, b + 1, departed);
    $display("tb_top: count %0d: %0d DetNet frames, %0d left", b + 1, offered, departed);
    check(offered == 20 && departed == 20, $sformatf("%0d of %0d DetNet frames of count %0d left", departed, offered,
                                                     b + 1));
    finish_early_case();
  endtask

  // Design review row 40: a PTP step on one of the clocks from u-7 to u+7
  // around a boundary of port 0, with early frames of the next cycle queue
  // released ahead and on the wire. One boundary a case, each case with its
  // own offset from u, frame length (2 to 15 beats) and step size. A frame
  // whose first beat the MAC has taken leaves whole. The frames that reach
  // the MAC before the earliest late release (u+16) were released ahead, and
  // the model judges every departure, drop and counter.
  //
  // Steps of whole nanoseconds move the node time's phase against the
  // 2.5 ns clock, so u-7 is stepped on twice: first with the node time on u
  // exactly at the boundary, when the announcement comes on u-4 and the
  // step suppresses it, and then a nanosecond and a half past it, when the
  // first early frame is already released (cycle timer page, Boundary
  // announcement).
  task automatic test_ptp_step_near(int direction);
    int sizes[3] = '{41, 401, 4001};
    int cases = 0;
    int expected = 0;
    int matched = 0;
    early_setup(4);
    feed_best_effort(4'b0001);
    wait_clocks(2 * 4000);
    for (int i = 0; i < 16; i++) begin
      int offset = i == 0 ? -7 : i - 8;
      int beats = 2 + (i * 5) % 14;
      int length = 64 * beats - 8;
      int step_ns = direction * sizes[i % 3];
      int count = (SPEC_ALLOWANCE_NS * 125 / 10 + length - 1) / length + 2;
      int first_tag;
      longint boundary_ns;
      int offered = 0;
      int on_wire = 0;
      int released = 0;
      int aborted = 0;
      int dropped = 0;
      string starts = "";

      // Early frames of the next cycle, then the step on u + offset. The
      // boundary comes from the grid, because the model records the node time
      // of the clock a boundary fell due on, up to a clock past it.
      wait_phase(5);
      boundary_ns = (longint'(ptp.ns) - grid_phase[0]) / grid_tc[0] * grid_tc[0] + grid_tc[0] + grid_phase[0];
      check(boundary_ns - next_boundary_ns(0) <= 0 && boundary_ns - next_boundary_ns(0) > -3,
            $sformatf("grid boundary at %0d ns, the model's at %0d ns", boundary_ns, next_boundary_ns(0)));
      first_tag = next_tag;
      offer_next_cycle(0, count, length, 0, 4);
      plan_u = -1;
      plan_s = -1;
      plan_offset = offset;
      plan_step_ns = step_ns;
      plan_boundary_ns = boundary_ns;
      while (plan_boundary_ns >= 0 || plan_s < 0) @(posedge clk);
      wait_clocks(3 * 4000);

      // Every frame of the case that started on the wire left whole
      for (int tag = first_tag; tag < first_tag + count; tag++) begin
        int id = sent[tag].model_id;
        if (id < 0) continue;
        offered++;
        if (depart_first_clock.exists(id)) begin
          starts = {starts, $sformatf(" u%+0d%s", depart_first_clock[id] - plan_u, depart_abort[id] ? "a" : "")};
          on_wire++;
          if (depart_first_clock[id] < plan_u + 16) released++;
          if (depart_abort[id]) aborted++;
        end else if (gtm_verdict(id, V_FATE) == 2 || gtm_verdict(id, V_DROP) != 0) begin
          dropped++;
        end
      end
      $display({"tb_top: step %0d ns on u%s%0d (u = clock %0d, %0d/65536 ns past the boundary, step on clock %0d), ",
                "%0d frames of %0d beats: %0d started, %0d of them released ahead, %0d aborted, %0d not sent"},
               step_ns, offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, plan_u, plan_phase, plan_s, offered,
               beats, on_wire, released, aborted, dropped);
      $display("tb_top: first beats at the MAC on%s", starts);
      check(plan_s - plan_u == offset, $sformatf("step on u%+0d, planned on u%+0d", plan_s - plan_u, offset));
      check(offered == count, $sformatf("%0d of %0d early frames admitted", offered, count));
      check(aborted == 0, $sformatf("%0d of %0d early frames on the wire aborted by a step on u%+0d", aborted, on_wire,
                                    offset));

      // The announcement on u-4 comes when the node time on u is less than 10 a / 256 past the boundary
      begin
        bit suppressed = offset == -7 && plan_phase < 10 * 163840 / 256;
        check((released > 0) != suppressed,
              $sformatf("%0d frames released ahead on a step on u%+0d, node time %0d/65536 ns past the boundary",
                        released, offset, plan_phase));
        cases++;
        if (!suppressed) expected++;
        if (released > 0) matched++;
      end
    end
    $display("tb_top: %0d cases, %0d with an early frame released ahead, %0d expected", cases, matched, expected);
    check(cases == 16 && expected == 15,
          $sformatf("%0d cases, %0d with a release expected, 15 planned", cases, expected));
    finish_early_case();
  endtask

  // Design review row 40 with a long released frame: 9,000-byte early
  // frames of port 0 (722 ns each) and a step on u-3 or u+2 that leaves the
  // first one on the wire past the end of its shortened cycle, keeps it
  // inside, skips a boundary or jumps back. The model fails a released frame
  // that is aborted although it ends inside its cycle, and one that leaves
  // whole past its cycle's end.
  task automatic test_ptp_step_near_long();
    int offsets[5] = '{-3, -3, -3, -3, 2};
    int steps[5] = '{9500, 3000, 9900, -12000, 9500};
    early_setup(4);
    feed_best_effort(4'b0001);
    wait_clocks(2 * 4000);
    for (int i = 0; i < 5; i++) begin
      int first_tag;
      longint boundary_ns;
      string starts = "";
      int released = 0;
      int whole = 0;

      wait_phase(5);
      boundary_ns = (longint'(ptp.ns) - grid_phase[0]) / grid_tc[0] * grid_tc[0] + grid_tc[0] + grid_phase[0];
      first_tag = next_tag;
      offer_next_cycle(0, 3, 9000, 0, 4);
      plan_u = -1;
      plan_s = -1;
      plan_offset = offsets[i];
      plan_step_ns = steps[i];
      plan_boundary_ns = boundary_ns;
      while (plan_boundary_ns >= 0 || plan_s < 0) @(posedge clk);
      wait_clocks(4 * 4000);
      for (int tag = first_tag; tag < first_tag + 3; tag++) begin
        int id = sent[tag].model_id;
        if (id < 0 || !depart_first_clock.exists(id)) continue;
        starts = {starts, $sformatf(" u%+0d%s", depart_first_clock[id] - plan_u, depart_abort[id] ? "a" : "")};
        if (depart_first_clock[id] < plan_u + 16) begin
          released++;
          if (!depart_abort[id]) whole++;
        end
      end
      $display({"tb_top: step %0d ns on u%+0d (u = clock %0d), 9,000-byte early frames at the MAC on%s, ",
                "%0d released ahead, %0d left whole"}, steps[i], offsets[i], plan_u, starts, released, whole);
      check(plan_s - plan_u == offsets[i], $sformatf("step on u%+0d, planned on u%+0d", plan_s - plan_u, offsets[i]));
      check(released == 1, $sformatf("%0d early frames released ahead of a step on u%+0d, 1 expected", released,
                                     offsets[i]));
    end
    finish_early_case();
  endtask

  // Design review case 24: swaps at a boundary with early frames held.
  // Port 0 goes from N = 4 to N = 3, whose ID does not follow, so its early
  // frames are dropped and counted. Port 1 goes to N = 5, whose ID follows,
  // with new DSCP values, so its early frames leave with the new marking.
  task automatic test_swap_early_commit();
    int tc = 10000;
    longint k_now;
    longint k_swap;
    longint target;
    longint drops_before;
    longint drops_after;
    int offered[2];
    int departed[2];
    early_setup(4);
    for (int p = 0; p < 2; p++) begin
      int n_new = p == 0 ? 3 : 5;
      cfg.port_cycle(p, 1, n_new, tc, 0);
      for (int f = 0; f < 24; f++) cfg.iface(f, p, 1, 1, mode_of(f), offset_of(f, p, n_new), 24'hFFFFFF, 16383);
    end
    for (int k = 0; k < 8; k++) begin
      cfg.cycle_to_dscp(1, 1, k, (k + 8) << 2 | 3);
      cfg.dscp_to_cycle(1, 1, (k + 8) << 2 | 3, k, 1);
    end
    feed_best_effort(4'b0011);

    // A cycle 20 m with m not a multiple of 3 starts ID 0 under N = 4 and 5, and not under N = 3
    k_now = longint'(ptp.ns) / tc;
    k_swap = (k_now / 20 + 1) * 20;
    while (k_swap - k_now < 4 || (k_swap / 20) % 3 == 0) k_swap += 20;
    target = gtm_bcount(0) + (k_swap - k_now);
    $display("tb_top: swaps armed for count %0d (cycle %0d)", target, k_swap);
    for (int p = 0; p < 2; p++) cfg.swap(p, target);
    while (gtm_bcount(0) < target - 1) @(posedge clk);
    wait_phase(5);
    offer_next_cycle(0, 20, 500, 0, 4);
    offer_next_cycle(1, 20, 500, 16, 4);
    read_drops(0, R_BOUNDARY, drops_before);
    while (gtm_bcount(0) < target + 1) @(posedge clk);
    wait_clocks(400);
    read_drops(0, R_BOUNDARY, drops_after);
    for (int p = 0; p < 2; p++) grid_n[p] = p == 0 ? 3 : 5;
    for (int p = 0; p < 2; p++) begin
      offered[p] = frames_of(p, target, departed[p]);
      $display("tb_top: port %0d count %0d: %0d DetNet frames, %0d left", p, target, offered[p], departed[p]);
    end
    check(offered[0] == 20 && departed[0] == 0, $sformatf("port 0: %0d of %0d DetNet frames left across a swap whose ID does not follow",
                                                          departed[0], offered[0]));
    check(drops_after - drops_before == 20, $sformatf("port 0: %0d boundary drops counted across the swap, 20 expected",
                                          drops_after - drops_before));
    check(offered[1] == 20 && departed[1] == 20, $sformatf("port 1: %0d of %0d DetNet frames left across a swap whose ID follows",
                                                           departed[1], offered[1]));
    finish_early_case();
  endtask

  // Early frames held while the MAC holds tready low from 100 ns before the
  // boundary to 300 ns after it, with best effort on the port. Every DetNet
  // frame of the new cycle must leave in it, after the stall.
  task automatic test_mac_stall_held();
    longint b;
    int offered;
    int departed;
    early_setup(4);
    feed_best_effort(4'b0001);
    wait_clocks(2 * 4000);
    wait_phase(5);
    b = gtm_bcount(0) + 1;
    offer_next_cycle(0, 20, 500, 0, 4);
    wait_before_boundary(0, 100);
    mac[0].stall_from = clock + 2;
    mac[0].stall_until = clock + 2 + 160;
    $display("tb_top: port 0 MAC stalls from clock %0d to %0d across count %0d", mac[0].stall_from,
             mac[0].stall_until, b);
    wait_clocks(3 * 4000);
    offered = frames_of(0, b, departed);
    $display("tb_top: count %0d: %0d DetNet frames, %0d left, %0d MAC waits", b, offered, departed, mac[0].waits);
    check(offered == 20 && departed == 20, $sformatf("%0d of %0d DetNet frames of count %0d left", departed, offered, b));
    check(mac[0].waits > 0, "the MAC stall held no frame back");
    finish_early_case();
  endtask

  // Control writes on a chosen clock, port stops and the boundary announcement
  localparam bit [19:0] REG_SWAP_CTRL = 20'h00100;
  localparam bit [19:0] REG_SWAP_TARGET = 20'h00104;
  localparam bit [19:0] REG_PORT_STATUS = 20'h00108;
  localparam bit [19:0] REG_BCOUNT = 20'h0010C;
  localparam longint CLOCK_TICKS = 163840;

  // Clock on which s_axil_bvalid last rose, noted on the falling edge
  longint bvalid_rise = -1;
  bit bvalid_before;

  always @(negedge clk) begin
    if (axil_bus.bvalid && !bvalid_before) bvalid_rise = clock + 1;
    bvalid_before = axil_bus.bvalid;
  end

  // First clock whose node time is at or past a time, from the falling edge
  // of the clock before it, with the node time advancing 2.5 ns a clock
  function automatic longint clock_reaching(longint at_ns);
    longint now = longint'(ptp.ns) * 65536 + longint'(ptp.frac);
    return clock + (at_ns * 65536 - now + CLOCK_TICKS - 1) / CLOCK_TICKS;
  endfunction

  // Node time of port 0's next grid boundary, with phase 0
  function automatic longint next_grid_ns(int port);
    return (longint'(ptp.ns) - grid_phase[port]) / grid_tc[port] * grid_tc[port] + grid_tc[port] + grid_phase[port];
  endfunction

  // Write a register so that s_axil_bvalid rises on a given clock. Address
  // and data go out together on the falling edge four clocks ahead and are
  // taken on the next rising edge, 3 clocks before bvalid.
  task automatic write_at(bit [19:0] address, bit [31:0] data, longint bvalid_clock);
    bit aw_done = 0;
    bit w_done = 0;
    int waited = 0;
    @(negedge clk);
    while (clock < bvalid_clock - 4) @(negedge clk);
    check(clock == bvalid_clock - 4, $sformatf("write of 0x%05h for bvalid on clock %0d started at clock %0d",
                                               address, bvalid_clock, clock));
    axil_bus.awaddr = address;
    axil_bus.awvalid = 1;
    axil_bus.wdata = data;
    axil_bus.wstrb = 4'hF;
    axil_bus.wvalid = 1;
    axil_bus.bready = 1;
    while (!(aw_done && w_done) && waited < 100) begin
      @(posedge clk);
      if (axil_bus.awvalid && axil_bus.awready) aw_done = 1;
      if (axil_bus.wvalid && axil_bus.wready) w_done = 1;
      @(negedge clk);
      if (aw_done) axil_bus.awvalid = 0;
      if (w_done) axil_bus.wvalid = 0;
      waited++;
    end
    while (waited < 100) begin
      @(posedge clk);
      if (axil_bus.bvalid) break;
      waited++;
    end
    check(waited < 100 && axil_bus.bresp == 2'b00, $sformatf("write of 0x%05h not answered OKAY", address));
    @(negedge clk);
    axil_bus.bready = 0;
    axil_bus.awvalid = 0;
    axil_bus.wvalid = 0;
    check(bvalid_rise == bvalid_clock, $sformatf("write of 0x%05h answered on clock %0d, planned on %0d", address,
                                                 bvalid_rise, bvalid_clock));
  endtask

  // PORT_STATUS and BCOUNT of a port
  task automatic read_port(int port, output bit running_bit, output int id, output longint bcount);
    bit [31:0] status;
    bit [31:0] count;
    axil.read_ok(REG_PORT_STATUS + 20'(32 * port), status);
    axil.read_ok(REG_BCOUNT + 20'(32 * port), count);
    running_bit = status[0];
    id = int'(status[6:4]);
    bcount = longint'(count);
  endtask

  // Wait until the node time is a share of the way into a grid cycle of a port
  task automatic wait_grid_phase(int port, int percent);
    longint start = clock;
    forever begin
      longint into = (longint'(ptp.ns) - grid_phase[port]) % grid_tc[port];
      if (into * 100 >= longint'(grid_tc[port]) * percent && into * 100 < longint'(grid_tc[port]) * (percent + 5))
        break;
      if (clock - start > 100000) begin
        fail_check($sformatf("port %0d never reached %0d %% of a grid cycle", port, percent));
        break;
      end
      @(posedge clk);
    end
  endtask

  // Enable mask of the ports, written to the block and the model
  task automatic set_enable(bit [3:0] mask);
    cfg.enabled = mask;
    axil.write_ok(REG_PORT_ENABLE, 32'(mask));
    for (int p = 0; p < 4; p++) gtm_set(F_PORT_ENABLE, p, 0, mask[p]);
  endtask

  // Tags of DetNet frames offered after a restart, with the count each must leave in
  int restart_tags[$];
  longint restart_counts[$];

  // Restart port 0 at a fifth of a grid cycle once the model keeps the count
  // the block shows, and check the start boundary: the timer runs, BCOUNT is
  // one up and the cycle ID is the grid's. Two DetNet frames with d = 1 follow.
  task automatic restart_port0(longint kept, output longint bcount, output longint drops);
    bit running_bit;
    int id;
    gtm_set(F_PORT_BCOUNT, 0, 0, kept);
    wait_grid_phase(0, 10);
    set_enable(4'hF);
    wait_clocks(200);
    read_port(0, running_bit, id, bcount);
    read_drops(0, R_BOUNDARY, drops);
    check(running_bit, "port 0 not running after its restart");
    check(bcount == kept + 1, $sformatf("BCOUNT %0d after the restart, %0d before it", bcount, kept));
    check(id == gtm_cycle_id(0), $sformatf("cycle ID %0d after the restart, the grid gives %0d", id,
                                           gtm_cycle_id(0)));
    check(gtm_bcount(0) == kept + 1, "model out of step with the restart");
    for (int k = 0; k < 2; k++) begin
      restart_tags.push_back(next_tag);
      restart_counts.push_back(bcount + 1);
      offer(transit(k, 0, k, 300, 1, grid_n[0]));
    end
  endtask

  // The frames offered after each restart left whole in the count after it
  function automatic void check_restart_frames();
    int left = 0;
    foreach (restart_tags[i]) begin
      int id = sent[restart_tags[i]].model_id;
      bit whole = id >= 0 && depart_first_clock.exists(id) && !depart_abort[id];
      if (whole) left++;
      check(whole && gtm_verdict(id, V_TARGET_B) == restart_counts[i],
            $sformatf("frame %0d offered after a restart: %s, count %0d, count %0d expected", id,
                      whole ? "left whole" : "did not leave whole", id >= 0 ? gtm_verdict(id, V_TARGET_B) : -1,
                      restart_counts[i]));
    end
    $display("tb_top: %0d of %0d frames offered after the restarts left whole in their counts", left,
             restart_tags.size());
  endfunction

  // Port 0 stopped with bvalid on u + offset of the boundary that ends an
  // overfilled cycle, then restarted. On u+4 the boundary is raised and
  // taken; before it the stop drops it, after it the stop comes too late.
  // BCOUNT, the cycle ID and the flush of the ending queue, which leaves
  // frames at the boundary, must all show one outcome.
  task automatic stop_near_boundary(int offset, int overfill);
    int n = grid_n[0];
    longint b;
    longint b0;
    longint bcount_s;
    longint bcount_r;
    longint drops0;
    longint drops_s;
    longint drops_r;
    longint boundary_ns;
    longint u;
    longint taken;
    int id0;
    int id_s;
    bit running_bit;

    // Overfill the next cycle with frames of d = 1
    b = gtm_bcount(0);
    while (gtm_bcount(0) == b) @(posedge clk);
    wait_phase(5);
    b = gtm_bcount(0);
    for (int k = 0; k < overfill; k++) offer(transit(k % 4, 0, k % 4, 1514, 1, n));
    while (gtm_bcount(0) < b + 1) @(posedge clk);
    wait_phase(40);
    read_port(0, running_bit, id0, b0);
    read_drops(0, R_BOUNDARY, drops0);
    check(b0 == b + 1 && id0 == gtm_cycle_id(0), $sformatf("BCOUNT %0d and ID %0d, model %0d and %0d", b0, id0,
                                                           gtm_bcount(0), gtm_cycle_id(0)));

    // Stop with bvalid on u + offset
    boundary_ns = next_grid_ns(0);
    @(negedge clk);
    u = clock_reaching(boundary_ns);
    write_at(REG_PORT_ENABLE, 32'hE, u + offset);
    cfg.enabled = 4'hE;
    gtm_set(F_PORT_ENABLE, 0, 0, 0);
    wait_clocks(100);
    read_port(0, running_bit, id_s, bcount_s);
    read_drops(0, R_BOUNDARY, drops_s);
    taken = bcount_s - b0;
    $display("tb_top: stop on u%+0d of count %0d (u = clock %0d): BCOUNT %0d, ID %0d, %0d frames left at a boundary",
             offset, b0 + 1, u, bcount_s, id_s, drops_s - drops0);
    check(!running_bit, $sformatf("stop on u%+0d: timer still running", offset));
    check(taken == 0 || taken == 1, $sformatf("stop on u%+0d: BCOUNT went from %0d to %0d", offset, b0, bcount_s));
    if (offset < 4)
      check(taken == 0, $sformatf("stop on u%+0d: boundary taken although it is raised on u+4", offset));
    if (offset > 4)
      check(taken == 1, $sformatf("stop on u%+0d: boundary raised and taken on u+4 but BCOUNT did not advance", offset));
    check(id_s == (id0 + taken) % n, $sformatf("stop on u%+0d: cycle ID %0d with BCOUNT %0d, from ID %0d at count %0d",
                                               offset, id_s, bcount_s, id0, b0));
    if (taken == 1)
      check(drops_s > drops0, $sformatf("stop on u%+0d: BCOUNT shows count %0d taken, but its ending queue kept its frames",
                                        offset, bcount_s));
    else
      check(drops_s == drops0, $sformatf({"stop on u%+0d: BCOUNT shows the boundary untaken, but %0d frames of its ",
                                          "ending queue were left at it"}, offset, drops_s - drops0));

    // Restart: the start boundary flushes what the stop left queued
    restart_port0(bcount_s, bcount_r, drops_r);
    check(drops_r > drops0, $sformatf("stop on u%+0d: the overfilled count left no frame at its boundary", offset));
    if (taken == 1)
      check(drops_r == drops_s, $sformatf("stop on u%+0d: %0d more frames left at the start after the boundary took them",
                                          offset, drops_r - drops_s));
  endtask

  // Frames queued for a later count, a stop, a restart and a second stop
  // with bvalid on e + offset, e the clock of the restart's bvalid. The start
  // boundary is raised on e + 72 and flushes every cycle queue.
  task automatic stop_near_start(int offset);
    int n = grid_n[0];
    int queued = 4;
    longint b;
    longint bcount_1;
    longint bcount_2;
    longint bcount_r;
    longint drops_1;
    longint drops_2;
    longint drops_r;
    longint e;
    longint taken;
    int id_1;
    int id_start;
    int id_2;
    bit running_bit;

    // Frames for two counts ahead, then a stop in mid-cycle
    b = gtm_bcount(0);
    while (gtm_bcount(0) == b) @(posedge clk);
    wait_phase(5);
    b = gtm_bcount(0);
    for (int k = 0; k < queued; k++) offer(transit(k % 2, 0, k % 2, 500, 2, n));
    wait_idle(4000);
    wait_clocks(150);
    wait_phase(40);
    set_enable(4'hE);
    wait_clocks(20);
    read_port(0, running_bit, id_1, bcount_1);
    read_drops(0, R_BOUNDARY, drops_1);
    check(!running_bit && bcount_1 == b, $sformatf("stop in mid-cycle: running %0d, BCOUNT %0d, count %0d", running_bit,
                                                   bcount_1, b));
    gtm_set(F_PORT_BCOUNT, 0, 0, bcount_1);

    // Restart, and stop again around its start boundary
    wait_grid_phase(0, 10);
    set_enable(4'hF);
    e = bvalid_rise;
    write_at(REG_PORT_ENABLE, 32'hE, e + offset);
    id_start = gtm_cycle_id(0);
    cfg.enabled = 4'hE;
    gtm_set(F_PORT_ENABLE, 0, 0, 0);
    wait_clocks(100);
    read_port(0, running_bit, id_2, bcount_2);
    read_drops(0, R_BOUNDARY, drops_2);
    taken = bcount_2 - bcount_1;
    $display("tb_top: stop on e%+0d after a restart (e = clock %0d): BCOUNT %0d, ID %0d, %0d frames left at a boundary",
             offset, e, bcount_2, id_2, drops_2 - drops_1);
    check(!running_bit, $sformatf("stop on e%+0d: timer still running", offset));
    check(taken == 0 || taken == 1, $sformatf("stop on e%+0d: BCOUNT went from %0d to %0d", offset, bcount_1, bcount_2));
    if (offset < 72)
      check(taken == 0, $sformatf("stop on e%+0d: start boundary taken although it is raised on e+72", offset));
    if (offset > 72)
      check(taken == 1, $sformatf("stop on e%+0d: start boundary raised on e+72 but BCOUNT did not advance", offset));
    check(id_2 == (taken == 1 ? id_start : id_1), $sformatf("stop on e%+0d: cycle ID %0d with BCOUNT %0d, %0d expected",
                                                           offset, id_2, bcount_2, taken == 1 ? id_start : id_1));
    if (taken == 1)
      check(drops_2 - drops_1 == queued, $sformatf({"stop on e%+0d: BCOUNT shows the start taken, but %0d of %0d ",
                                                    "queued frames were flushed"}, offset, drops_2 - drops_1, queued));
    else
      check(drops_2 == drops_1, $sformatf("stop on e%+0d: BCOUNT shows the start untaken, but %0d frames were flushed",
                                          offset, drops_2 - drops_1));

    // Start again: every queued frame flushed once
    restart_port0(bcount_2, bcount_r, drops_r);
    check(drops_r - drops_1 == queued, $sformatf("stop on e%+0d: %0d of %0d queued frames flushed by the starts", offset,
                                                 drops_r - drops_1, queued));
  endtask

  // Stops of port 0 on every clock from u-1 to u+8 of a boundary and around
  // a start boundary (N 4, Tc 2 us)
  task automatic test_stop_boundary();
    base_setup(4, 2000, 1, 2, 4);
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end
    for (int offset = -1; offset <= 8; offset++) stop_near_boundary(offset, 20);
    for (int offset = 70; offset <= 74; offset++) stop_near_start(offset);
    wait_idle(100000);
    wait_clocks(4 * 800);
    check_restart_frames();
    finish_test(100);
  endtask

  // Early frames of port 0's next cycle and where their first beats reached
  // the MAC, counted from a clock
  task automatic early_departures(int first_tag, int count, longint from, output longint first, output int left,
                                  output int aborted, output string starts);
    first = -1;
    left = 0;
    aborted = 0;
    starts = "";
    for (int tag = first_tag; tag < first_tag + count; tag++) begin
      int id = sent[tag].model_id;
      if (id < 0 || !depart_first_clock.exists(id)) continue;
      starts = {starts, $sformatf(" %+0d%s", depart_first_clock[id] - from, depart_abort[id] ? "a" : "")};
      if (first < 0 || depart_first_clock[id] - from < first) first = depart_first_clock[id] - from;
      if (depart_abort[id]) aborted++;
      else left++;
    end
  endtask

  // A swap armed for port 0's next boundary and disarmed with bvalid on
  // u + offset. A swap point is never announced, and a held boundary can no
  // longer be, so from a disarm on u+3 on the early frames take the late
  // release and reach the MAC on u+16, 12 clocks after the take on u+4.
  // A disarm from u-5 to u+2 may let the boundary be announced late.
  task automatic ahead_swap_case(int offset);
    int count = 3;
    int first_tag;
    int left;
    int aborted;
    longint b;
    longint boundary_ns;
    longint u;
    longint first;
    string starts;
    bit running_bit;
    int id;
    longint bcount;
    bit [31:0] status;
    b = gtm_bcount(0);
    while (gtm_bcount(0) == b) @(posedge clk);
    wait_phase(5);
    b = gtm_bcount(0);
    boundary_ns = next_grid_ns(0);
    @(negedge clk);
    u = clock_reaching(boundary_ns);
    check(u - clock >= 300, $sformatf("swap armed %0d clocks before its boundary", u - clock));
    axil.write_ok(REG_SWAP_TARGET, 32'(b + 1));
    axil.write_ok(REG_SWAP_CTRL, 1);
    gtm_set(F_SWAP_ARM, 0, 0, b + 1);
    first_tag = next_tag;
    offer_next_cycle(0, count, 500, 0, grid_n[0]);
    write_at(REG_SWAP_CTRL, 0, u + offset);
    gtm_set(F_SWAP_ARM, 0, 0, -1);
    wait_clocks(2 * 800);
    axil.read_ok(REG_PORT_STATUS, status);
    early_departures(first_tag, count, u, first, left, aborted, starts);
    $display("tb_top: swap disarmed on u%+0d (u = clock %0d), bank %0d after the boundary, early frames at the MAC on u%s",
             offset, u, status[1], starts);
    check(left == count && aborted == 0, $sformatf("swap disarmed on u%+0d: %0d of %0d early frames left whole, %0d aborted",
                                                   offset, left, count, aborted));
    if (first >= 0 && first < 16)
      check(first <= 8, $sformatf({"swap disarmed on u%+0d: early frames released ahead to reach the MAC on u%+0d, ",
                                   "announced while the boundary was held"}, offset, first));
    if (offset >= 3)
      check(first >= 16, $sformatf({"swap disarmed on u%+0d, after the boundary fell due: early frames at the MAC on ",
                                    "u%+0d, before the late release on u+16"}, offset, first));
    if (offset <= -6)
      check(first >= 0 && first <= 1, $sformatf("swap disarmed on u%+0d: early frames at the MAC on u%+0d, not released ahead",
                                                offset, first));
  endtask

  // A forward step of port 0's node time 76 to 80 clocks before its next
  // boundary, with early frames of the next cycle queued. No boundary is
  // announced while the step's derivation runs, and the boundary of the old
  // schedule falls due before it ends, so the frames take the late release:
  // the take comes no sooner than s+80, after the outcome, and the frames
  // reach the MAC 12 clocks after it.
  task automatic ahead_step_case(longint step_ns, int offset);
    int count = 3;
    int first_tag;
    int left;
    int aborted;
    longint b;
    longint first;
    string starts;
    b = gtm_bcount(0);
    while (gtm_bcount(0) == b) @(posedge clk);
    wait_phase(5);
    first_tag = next_tag;
    offer_next_cycle(0, count, 500, 0, grid_n[0]);
    plan_u = -1;
    plan_s = -1;
    plan_offset = offset;
    plan_step_ns = step_ns;
    plan_boundary_ns = next_grid_ns(0);
    while (plan_boundary_ns >= 0 || plan_s < 0) @(posedge clk);
    wait_clocks(2 * 800);
    early_departures(first_tag, count, plan_s, first, left, aborted, starts);
    $display("tb_top: step %0d ns on u%+0d (u = clock %0d), early frames at the MAC on s%s", step_ns, plan_s - plan_u,
             plan_u, starts);
    check(plan_s - plan_u == offset, $sformatf("step on u%+0d, planned on u%+0d", plan_s - plan_u, offset));
    check(left == count && aborted == 0, $sformatf("step %0d ns on u%+0d: %0d of %0d early frames left whole, %0d aborted",
                                                   step_ns, offset, left, count, aborted));
    check(first >= 92, $sformatf({"step %0d ns on u%+0d: early frames at the MAC on s%+0d, before the late release ",
                                  "after a take on s+80"}, step_ns, offset, first));
  endtask

  // Boundary announcement: swaps disarmed around u+3, then forward steps
  // (N 5, Tc 2 us)
  task automatic test_ahead_late();
    int steps[3] = '{9, 185, 195};
    base_setup(5, 2000, 1, 2, 4);
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end
    track_margin = 1;
    for (int offset = -7; offset <= 6; offset++) ahead_swap_case(offset);
    margins_only = 1;
    foreach (steps[i])
      for (int offset = -80; offset <= -76; offset++) ahead_step_case(steps[i], offset);
    wait_idle(100000);
    wait_clocks(4 * 800);
    report_margins();
    track_margin = 0;
    finish_test(100);
  endtask

  // One 4,000-byte DetNet frame for the running cycle of port 0, right after
  // a boundary, and a stop whose bvalid comes offset clocks after the clock
  // the MAC takes its first beat, planned from the delay of the frame before.
  // A committed frame must leave whole and be counted as sent.
  task automatic stop_commit_case(bit stop, int offset, inout longint delay, inout int committed);
    int tag;
    int id;
    longint b;
    longint last_clock;
    longint first_clock = -1;
    longint sent_before;
    longint sent_after;
    longint dropped_before = 0;
    longint dropped_after = 0;
    longint value;
    longint bcount_s;
    longint bcount_r;
    longint drops_r;
    longint bvalid_clock = -1;
    int reasons[3] = '{R_BOUNDARY, 20, 21};
    int id_s;
    bit running_bit;
    bit whole;
    // Skip a cycle, so the frames of the last restart are gone
    b = gtm_bcount(0);
    while (gtm_bcount(0) < b + 2) @(posedge clk);
    wait_phase(1);
    axil.read64(REG_SENT, sent_before);
    foreach (reasons[r]) begin
      read_drops(0, reasons[r], value);
      dropped_before += value;
    end
    tag = next_tag;
    offer(transit(0, 0, 0, 4000, 0, grid_n[0]));
    while (sent[tag].model_id < 0) @(posedge clk);
    id = sent[tag].model_id;
    last_clock = sent[tag].last_clock;

    // Stop once the frame is committed
    if (stop) begin
      write_at(REG_PORT_ENABLE, 32'hE, last_clock + delay + offset);
      bvalid_clock = bvalid_rise;
      cfg.enabled = 4'hE;
      gtm_set(F_PORT_ENABLE, 0, 0, 0);
    end
    wait_clocks(400);
    if (depart_first_clock.exists(id)) first_clock = depart_first_clock[id];
    whole = first_clock >= 0 && !depart_abort[id];
    axil.read64(REG_SENT, sent_after);
    foreach (reasons[r]) begin
      read_drops(0, reasons[r], value);
      dropped_after += value;
    end
    if (first_clock >= 0) delay = first_clock - last_clock;
    if (!stop) begin
      $display("tb_top: 4,000-byte frame %0d at the MAC %0d clocks after its last beat went in", id, delay);
      check(whole && sent_after == sent_before + 1, $sformatf("frame %0d without a stop did not leave whole", id));
      return;
    end

    // A frame neither sent nor dropped was still queued when the scheduler stopped
    if (first_clock < 0 && dropped_after == dropped_before) begin
      $display("tb_top: stop with bvalid on F%+0d came before frame %0d was committed", bvalid_clock - last_clock - delay,
               id);
      check(offset < -8, $sformatf("stop planned on F%+0d: frame %0d not committed", offset, id));
    end else begin
      committed++;
      $display("tb_top: stop with bvalid on F%+0d (planned F%+0d): frame %0d %s, %0d sent and %0d dropped meanwhile",
               bvalid_clock - last_clock - delay, offset, id,
               first_clock < 0 ? "never reached the MAC" : depart_abort[id] ? "aborted" : "left whole",
               sent_after - sent_before, dropped_after - dropped_before);
      check(whole, $sformatf("stop planned on F%+0d: committed frame %0d %s", offset, id,
                             first_clock < 0 ? "never reached the MAC" : "was aborted (tuser[0] on its last beat)"));
      check(sent_after == sent_before + 1 && dropped_after == dropped_before,
            $sformatf("stop planned on F%+0d: committed frame %0d counted %0d sent and %0d dropped", offset, id,
                      sent_after - sent_before, dropped_after - dropped_before));
    end
    read_port(0, running_bit, id_s, bcount_s);
    check(!running_bit && bcount_s == gtm_bcount(0), $sformatf("stop in mid-cycle: running %0d, BCOUNT %0d, model %0d",
                                                              running_bit, bcount_s, gtm_bcount(0)));
    restart_port0(bcount_s, bcount_r, drops_r);
  endtask

  // Stops of port 0 from before the commit of a 4,000-byte DetNet frame to
  // its last beat (N 4, Tc 2 us, dmin 0)
  task automatic test_stop_commit();
    int offsets[18] = '{-30, -28, -26, -24, -16, -8, -4, -2, -1, 0, 1, 2, 4, 8, 16, 32, 48, 62};
    longint delay = -1;
    int committed = 0;
    base_setup(4, 2000, 0, 2, 4);
    for (int i = 0; i < 4; i++) begin
      npu[i].avoid_boundaries = 1;
      npu[i].avoid_crossing = 1;
    end
    track_margin = 1;
    stop_commit_case(0, 0, delay, committed);
    foreach (offsets[i]) stop_commit_case(1, offsets[i], delay, committed);
    $display("tb_top: %0d of %0d stops came after the frame's commit", committed, $size(offsets));
    wait_idle(100000);
    wait_clocks(4 * 800);
    check_restart_frames();
    report_margins();
    track_margin = 0;
    finish_test(100);
  endtask
