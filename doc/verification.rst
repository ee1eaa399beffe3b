Verification
============

Top-level testbench
-------------------

The top-level testbench ``tb_top`` (``dv/top``) drives ``gt_tcqf_top`` through
its flat ports only. Every frame it sends is also handed to the transaction
level reference model ``dv/model/gt_ref_model.c``, which the testbench calls
over DPI-C. The model predicts each frame's verdict, and the testbench checks
every frame that leaves an egress port, and every counter, against that
prediction. Nothing expected is read from the design.

The testbench is made of these parts:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Job
   * - AXI4-Lite master
     - Programs the block through the register map of the interface page, one
       access at a time, and reads the 64-bit counters low word first. Every
       setting is written to the model in the same call.
   * - NPU drivers
     - One per pipe. Send frames with their sideband, one beat a clock or
       with set gaps, and keep ``tvalid`` and the beat steady until
       ``tready``. A frame's incoming cycle is written into its tag as the
       frame starts, either as a distance ``d`` from the port's current cycle
       or as the cycle of an upstream sender seen through a link delay.
   * - PTP source
     - Node time advancing 2.5 ns a clock (``ptp_ns`` and ``ptp_frac``), with
       steps on request.
   * - MAC models
     - One per port. Drain at 100 Gb/s from a small buffer and lower
       ``tready`` only between frames. Each frame's wire start and the end of
       its FCS are computed in node time, with 24 bytes of overhead.
   * - Scoreboard
     - Identifies each egress frame by the mark the driver wrote into its
       source address, checks it against the model, and checks that only the
       tag field and the IPv4 checksum changed.
   * - Captures
     - One pcap file per pipe and per port, and one expectation file per
       port, in the test's output folder (``+OUT``).
   * - Watchdog
     - Ends the test with ``$fatal`` past 20 million clocks, or after
       200,000 clocks in which no frame moved while frames were waiting.

At the end of a test the testbench lets queued frames drain, compares every
drop counter, the sent counters by kind, the resynchronization counters and
the late, early and over-budget counters of every interface it used, checks
that every frame it sent in is counted exactly once as sent or dropped, and
then runs ``dv/scripts/check_pcap.py``. That script decodes the captures with
tshark and checks, frame by frame, the MPLS TC or DSCP that the model
expects, every other TC, DSCP and ECN value, every TTL and hop limit, and
every IPv4 header checksum that verified as sent. Its exit status is one of
the test's checks, so a missing tshark or an unreadable capture fails the test.

Cell conservation is checked at every quiet point, which is the end of the
drain and any pause a test makes with nothing in flight. The model's accounts
must equal a recount from its queued frames, and its free, queued and
in-flight cells must add up to the buffer. The testbench also reads the
occupancy registers of the interface page there, unless ``+OCCUPANCY_REGS=0``
is given. The
free cells of the four groups, the reserves, the shared pool, the reclaim
accounts and the in-flight account must add up to the buffer, with nothing in
flight or waiting for reclaim, and every reserve and class account must lie
between the model's charge and the charge less the cells that the model
cannot know (a long frame's cells depend on its head position).

The over-contract counter of each DetNet-PE flow is compared in the tests
that name it below. The testbench reads the counter of every flow that
carried PE frames and of up to eleven flows on every pipe (the first, the
middle, the last and eight spread over the table), each twice, because a
read must not clear it. Every counter must equal the model's count within
the flow's open frames, and together they must equal the port counters of
reason 8. The flow just past the last one (``BUILD`` [31:16]) answers SLVERR
with 0 on every pipe. In the MPLS-only build the counters of flows 0, 1, 511
and 1,023 of every pipe answer SLVERR with 0 instead.

A test passes when it ends with ``TEST PASSED checks=<n>``. Every mismatch is
reported with ``$error``.

Reference model
---------------

The model is written from the requirements, the architecture and the unit
pages of this specification. It is called once a clock with the node time,
and once per frame with the frame's bytes, its sideband and the clocks of its
first and last beats. The parser and mapper part of a verdict is taken at the
decision point, two clocks after the last beat, with the port's cycle as the
mapper sees it then. The admission part is taken ``LAT_DECISION`` clocks after
the last beat. Both take the four pipes of one clock in pipe order.

The mapper sees a new cycle a fixed number of clocks after its boundary falls
due, which is the first clock whose node time is at or past the boundary. The
testbench takes 8 clocks from the cycle timer and egress pages. You can change
it with ``+PUBLISH_MIN`` and ``+PUBLISH_MAX``, and a decision between the two
is accepted either way.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Area
     - What the model predicts
   * - Parser
     - Runt, giant, bad ``tkeep``, bad class, missing tag, a TC value that is
       not a valid cycle, an unmapped DSCP, and the build options. It reads
       the tag field itself from the frame's bytes.
   * - Cycle grid
     - Cycle ``k``, ID and boundary count ``b`` of each port from node time,
       with the start boundary, PTP steps (stretch, skipped boundaries,
       resynchronization) and bank swaps. A step's outcome takes effect 79
       clocks after it, and a boundary of the old schedule that falls due
       meanwhile is issued as usual.
   * - Mapper
     - Wrong pipe, disabled interface, stopped port, outgoing cycle, distance
       ``d``, late and early against the window, target count, and the byte
       and cell budget of each (interface, port, cycle), charged when the
       mapper passes the frame.
   * - Regulator
     - Earliest cycle from PE dmin to the look-ahead with room in the flow's
       byte and cell contract, over contract, and flow bound to another port.
   * - Admission
     - Reserve, shared pool, class threshold with α, checks in pipe order
       against the start-of-clock value less earlier lanes, and refunds seen
       two clocks later. The enqueue follows the check by the placement's
       latency.
   * - Departures
     - Per port and cycle, the DetNet frames of the cycle in queue order, and
       for each whether it must leave, may leave or cannot fit, from the
       guard, allowance, overhead and byte time. The first frames of a cycle
       may have been committed early and held, so at best they start at the
       boundary. Best-effort and demoted frames in decision order within
       their class queue. The wire start and the end of the FCS of every
       DetNet frame lie inside its cycle in node time. The best-effort
       departures of a port follow the DWRR rules.
   * - Marking
     - Outgoing TC, or the port's DSCP for the cycle, and the demotion marks.
   * - Counters
     - Drops by port and reason, late, early and over budget by (interface,
       port), over contract by flow, sent frames and bytes by kind,
       resynchronizations.

Some outcomes depend on clocks that the specification leaves free. The model
then gives the frame both possible verdicts and accepts either, and the
counters are compared within the number of such frames. This happens for:

- a decision between ``+PUBLISH_MIN`` and ``+PUBLISH_MAX`` clocks after a
  boundary, or within 160 clocks after a PTP step, including a PE frame
  that is over contract on one side only, which keeps its flow's counter open
  until the frame leaves;
- an admission check near an account limit, because frees are seen by the
  model only when the frame has left the MAC (up to 32 cells a port are
  taken as possibly freed earlier), and the group floor is estimated from
  the totals;
- a DetNet frame whose end in its cycle lies between the earliest and the
  latest start the scheduler can give it, where the latest is checked against
  the time to the boundary less the egress page's margin of one clock of
  drain, its rounding and one more clock of tolerance for the design's
  pipeline;
- a DetNet frame behind a MAC that held a first beat back while its wire was
  idle. The testbench reports every such clock to the model, which moves the
  latest end of every DetNet frame of the running cycle that has not left by
  one clock. A frame whose latest end then passes the limit may be dropped at
  departure, and one that could not end before its boundary even if it
  started on the next clock must be. A frame that may be dropped can be
  passed by the frames behind it;
- every best-effort admission in ``top_dwrr_share`` and ``top_dwrr_detnet``,
  where each class sits at its threshold and the clock on which the buffer
  reports a free is not specified.

An open admission counts against later checks on both sides until it is
settled. A frame that the model refused but the block may have admitted adds
its cells to the pessimistic side, and one that the model admitted but the
block may have refused is taken off the optimistic side. It is settled by
its own departure, by the departure of a later frame of its class queue
(class queues keep decision order), by the close of its DetNet cycle, or at
the end of the test.

Frames are charged by one of two rules, which the testbench picks with
``+STAGED_PLACEMENT``. With the write placement of the buffer manager page
(``+STAGED_PLACEMENT=1``), budgets, contracts and accounts charge a frame the
cells its length gives (one for one to three beats, ``ceil((B + 3) / 4)`` for
B beats otherwise), a short frame takes one cell, and a frame is enqueued
``LAT_ENQUEUE`` (96) clocks after its last beat. From its enqueue an account
may hold fewer cells than the charge, and checks near the limit are accepted
either way. With ``+STAGED_PLACEMENT=0`` the model charges the worst
placement, takes a frame's cells from the write position of its first beat,
and enqueues a frame ``LAT_DECISION`` clocks after its last beat.

The model does not predict the time at which a frame leaves, only the cycle
it must leave in and its order. It predicts the DWRR shares over a long run
from the quanta, and replays the best-effort departures of a port against
the DWRR rules of the egress page. Between two sends it walks the search
from the pointer, with turns that send nothing where a quantum is below a
frame, until the sent class's least possible deficit covers its frame. Each
deficit is kept as a range, because a class may or may not have been empty
after a send, or passed over with a head that did not fit and so credited
its quantum. Every head of the decision that sent a frame, the pending
queue's included, meets one room, so a class whose head was queued in time
and is no longer than that frame was eligible in it. A class met before a possible turn without a
send is judged only against the room of its own decision. A departure fails the replay when
a class that was surely eligible should have been served instead: its next frame was enqueued before
the earliest clock the decision can have had (400 clocks before the first
beat at the MAC, plus 16 for the queue manager) and would have ended at least
500 ns before the cycle's end less the guard. From the same record the model
finds every stretch in which a class queue was surely empty, which the DWRR
tests use to check that every class stayed backlogged while they measured.
The model also runs the DWRR rules on their own beside DetNet, decision by
decision with the fit test at the cycle's end, over thousands of cycles, and
measures each class's share error over every window of 50 cycles. Its own
test uses this to check a choice of quanta against the share bound of the
egress page.
The model has no model of ECC
errors, error injection, the reclaim engine's timing or interrupts.

The model has its own test, ``dv/model/test_ref_model.c``, which checks it
on cases worked by hand from the requirements: the sender's cycle 1 landing
in the receiver's cycle 3 with N = 3, window drops, a 9,216-byte frame at
``d = dmax`` one byte over its budget, regulator placement, same-clock
admission with refunds, the guard, a frame within one clock of drain of
the time to the boundary, the parser, the class threshold, PTP steps,
a change of N at a swap, length-only charges, a flow at exactly its contract
in 256-byte frames, the over-contract counters of flows (flow port drops not
counted, a binding write keeping the count, the layout build's 7-bit flow
index, and a counter left open at a boundary), the enqueue latency,
occupancy through admission and release, the DWRR replay of sequences that
keep and break the rules, the credit of a class passed over at the end of a
cycle, open admissions on both sides of an account, frames held for a
boundary that start with it, and MAC waits in front of the last frames of a
cycle. Run it with ``make model-check``.

Frames
------

``dv/scripts/gen_frames.py`` builds frames with scapy: MPLS with one to four
labels, zero to two VLAN tags, IPv4 and IPv6 with DSCP, from 60 to 9,212
stream bytes, and broken frames for the parser. It writes them to
``dv/tests/cases/*.frames``, one header line per frame followed by one line
of hex per beat. The files are committed, and you regenerate them with
``python3 dv/scripts/gen_frames.py``. Bulk traffic is built in the testbench
from a seeded generator.

Top-level tests
---------------

Every test runs on a fixed seed with the design starting from a random state.
Tc is 4 µs unless stated. Every port of every test, and of the three-node
chain (``top_chain_be0``, ``top_chain_be200``), uses the guard that the
egress page recommends (Guard), 47 ns.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Test
     - Stimulus and checks
     - Model prediction used
   * - ``top_transit``
     - DetNet transit and best effort from all four pipes to all four ports,
       every encapsulation, 60 to 2,000 bytes, N = 8, window [1, 4].
     - Verdicts, tags, cycle and order of every DetNet departure, order per
       class queue, counters.
   * - ``top_transit_mix``, ``top_dscp_mix``
     - The scapy frames of ``transit_mix`` and ``dscp_mix`` (IPv4 and IPv6
       DSCP tags, checksums).
     - As above, and the DSCP of each outgoing cycle.
   * - ``top_parse_errors``
     - Runts, giants, bad ``tkeep``, classes 10 to 15, frames without the
       label the interface reads, between good frames.
     - Drop reason of every frame.
   * - ``top_reference_n3``
     - N = 3, offset 2, window [1, 2]. Frames with TC 1 sent in the
       receiver's cycles 1, 2 and 3.
     - Ten frames in one cycle with ID 0, five late. The test also checks
       these numbers directly.
   * - ``top_line_rate_64``
     - 64-byte frames on every clock on every pipe, each pipe to its own
       port, held to 400 cells a cycle by the budgets.
     - Over-budget counts, departures. ``tready`` may be low on at most one
       clock in 1,024.
   * - ``top_variation_045``, ``top_variation_060``
     - Upstream senders with a link delay of 1.5 Tc plus a variation of up
       to 0.45 Tc or 0.6 Tc, N = 4, window [1, 2].
     - Late counts. At 0.45 Tc the model must predict no late frame, at
       0.6 Tc some.
   * - ``top_backpressure``
     - As ``top_transit``, with MAC buffers of 128 bytes and random stalls
       between frames.
     - As ``top_transit``.
   * - ``top_reset_mid``
     - Reset in mid-traffic, checks that every ready and valid is low during
       reset, then an ID read presented on the first clock after reset, a
       register write and traffic again.
     - A fresh model after the reset. Frames from before it must never
       leave.
   * - ``top_random_init``
     - ``top_transit`` on another seed and a shorter run.
     - As ``top_transit``.
   * - ``top_one_group``
     - 64-byte frames of every port with their heads on one bank of one
       group, DetNet at half of each port's line rate.
     - Every admitted DetNet frame leaves in its cycle.
   * - ``top_burst_64``
     - 512 clocks of 64-byte frames on every pipe, each into its own queue.
     - No stall of ``tready`` and no frame lost.
   * - ``top_budget_9216``
     - Two 9,216-byte frames at ``d = dmax``, one against a budget one byte
       short.
     - The first is over budget, the second leaves.
   * - ``top_ptp_step``
     - DetNet backlog on every port, N = 4. Steps of half a cycle forward and
       back in mid-cycle, forward over a boundary, and ten cycles back.
     - Cycle grid after each step, resynchronization count, no DetNet frame
       outside its cycle in node time. Frames of a stepped cycle may leave or
       be dropped, as boundary or PTP-step drops.
   * - ``top_dwrr_share``
     - Best effort of all eight classes on port 0 at about four times line
       rate, 60 to 1,514 bytes, Tc = 10 µs, measured over 50 cycles.
     - Each class within 2 % of quantum over the sum of quanta, best effort
       on the wire at least 95 % of the time, order within each class, the
       DWRR replay, and no class queue empty while measured.
   * - ``top_swap_n4_n5``
     - N from 4 to 5 at a bank swap on every port, at a cycle where both ID
       sequences restart at 0, with every cycle queue occupied (window
       [1, 3]).
     - Departures and tags under both N, no loss at the swap, new bank and
       N in ``PORT_STATUS``.
   * - ``top_bank_pattern_64``, ``top_bank_pattern_128``,
       ``top_bank_pattern_133``, ``top_bank_pattern_1518``,
       ``top_bank_pattern_mix``
     - Design review case 12 on port 0, Tc = 10 µs, N = 4, window [1, 1],
       guard 47 ns (the egress page's recommended guard) and allowance
       123 ns (the read path latency of the egress page). Every 16 clocks
       each pipe sends one DetNet frame whose first beat has the phase that
       puts its head at position 0 of group 0 under a placement by slot,
       and three best-effort frames behind it, all
       of 64, 128, 133 or 1,518 bytes, or each of 64 to 1,518 bytes drawn
       at random (``_mix``). Interface budgets hold DetNet to half the port,
       in stream bytes for ``_mix``.
     - No admitted DetNet frame lost, each one's FCS ends inside its cycle,
       DetNet on at least 49 % of the wire time, best effort on at least
       95 % of the rest.
   * - ``top_round_robin_64``
     - Design review case 10: each pipe sends port 0 one 64-byte frame every
       16 clocks at that phase, three in four DetNet (50 % of the port).
     - No DetNet frame refused, lost or late.
   * - ``top_contract_phase``
     - Design review case 14: one PE flow at exactly its byte and cell
       contract (ten 256-byte frames a cycle), two cycles at each of the 16
       phases of the buffer's rotation.
     - Every frame of the flow admitted and sent.
   * - ``top_dwrr_detnet``
     - As ``top_dwrr_share``, with DetNet paced at 50 % of port 0's wire time
       (60 to 1,514 bytes) over four interfaces, guard 47 ns and allowance
       123 ns.
     - As ``top_dwrr_share``, and no DetNet frame lost. Best effort must fill
       95 % of the time that DetNet leaves free.
   * - ``top_dwrr_detnet_quanta``, ``top_dwrr_detnet_floor``
     - As ``top_dwrr_detnet``, with quanta in proportion to the shares and a
       small sum: 64 (c + 1) bytes (shares of 1/36 to 8/36, sum 2,304), and
       48 (c + 3) bytes (every share at least 5.8 %, sum 2,496).
     - As ``top_dwrr_detnet``. Class 0's share of 2.8 % in the first test is
       below the share floor of the egress page (3.5 %), so its 2 % holds
       there by measurement only and is not guaranteed by the bound.
   * - ``top_mac_stall_last_detnet``
     - Design review case 23. 78 DetNet frames of 1,518 bytes fill one
       cycle of port 0 back to back, Tc = 10 µs, N = 4, guard 47 ns and
       allowance 123 ns. When the MAC
       finishes the 76th, it holds ``tready`` low in front of the 77th until
       its wire has run idle long enough that the 78th could end no earlier
       than 40 ns past the boundary less the guard.
     - The 77th leaves inside the cycle. The 78th is dropped at departure
       and never reaches the MAC, and exactly one boundary drop is counted
       on the port (``DROPS`` read through AXI4-Lite before and after the
       cycle). Counters against the model, which is told of every MAC wait.
   * - ``top_ptp_step_early_fwd``, ``top_ptp_step_early_back``
     - Design review case 24. Best effort on port 0, the cycle
       before count ``b`` overfilled with 130 DetNet frames of 1,000 bytes,
       and 20 DetNet frames of 500 bytes for count ``b``, so the first of them
       are committed early. A PTP step of +5 µs or -5 µs 40 ns before the
       boundary into ``b``.
     - All 20 frames of count ``b`` leave inside it, none is dropped, and no
       DetNet frame leaves outside its cycle. Counters against the model.
   * - ``top_ptp_step_near_fwd``, ``top_ptp_step_near_back``
     - Design review row 40. Best effort on port 0 and, for each of 16
       boundaries, enough DetNet frames of one length for the next cycle to
       fill the allowance, so the first ones are released ahead. A PTP step
       on one of the clocks from ``u-7`` to ``u+7``, a different one at each
       boundary and ``u-7`` twice, forward or back by 41 ns, 401 ns or
       4,001 ns in turn, with frames of 2 to 15 beats. The steps move the
       node time on ``u`` from 0 to 2 ns past the boundary.
     - No frame of a case that started on the wire is aborted. Every case
       has a frame released ahead (first beat at the MAC before ``u+16``),
       except a step on ``u-7`` with the node time on ``u`` less than
       ``10 a / 256`` past the boundary, which suppresses the announcement.
       The model fails an abort of a frame released ahead that ends inside
       its cycle, and judges every departure, drop and counter.
   * - ``top_ptp_step_near_long``
     - As ``top_ptp_step_near_fwd`` with three 9,000-byte early frames a
       boundary and five steps: +9.5 µs on ``u-3`` (the first frame no
       longer fits its cycle), +3 µs on ``u-3`` (it fits), +9.9 µs on
       ``u-3`` (a skipped boundary), -12 µs on ``u-3`` (a jump), and +9.5 µs
       on ``u+2``.
     - One frame released ahead in each case. The model fails a released
       frame that is aborted while it ends inside its cycle, and one that
       leaves whole past the end of its cycle.
   * - ``top_swap_early_commit``
     - Case 24. Best effort on ports 0 and 1 and 20 DetNet frames of 500
       bytes each for the swap cycle. Port 0 swaps from N = 4 to N = 3 at a
       cycle whose ID does not follow, and port 1 to N = 5 at a cycle where
       both sequences restart at 0, with new DSCP values in the new bank.
     - On port 0 none of the 20 frames leaves and exactly 20 boundary drops
       are counted. On port 1 all 20 leave in the swap cycle, marked with the
       DSCP of the new bank. Counters against the model.
   * - ``top_mac_stall_held``
     - Case 24. Best effort on port 0 and 20 DetNet frames of 500 bytes for
       count ``b``. The MAC holds ``tready`` low from 100 ns before the
       boundary into ``b`` to 300 ns after it.
     - All 20 frames leave inside count ``b``, and the stall held at least
       one first beat back with the wire idle. Counters against the model.
   * - ``top_stop_boundary``
     - Port 0 (N = 4, Tc = 2 µs) stopped by a ``PORT_ENABLE`` write whose
       ``s_axil_bvalid`` rises on each clock from ``u-1`` to ``u+8`` of a
       boundary that ends a cycle overfilled with DetNet, and on each clock
       from ``e+70`` to ``e+74``, ``e`` being the clock of the enable's
       ``bvalid``, with frames queued for a later count. Each stop is
       followed by a restart and two DetNet frames.
     - While stopped, ``BCOUNT`` is one up exactly when the boundary was
       taken (never before ``u+4`` or ``e+72``, always after), the cycle ID
       of ``PORT_STATUS`` moved with it, and the frames of the ending queue
       (or every queued frame, for a start) were left at the boundary
       exactly when it was taken. After the restart ``BCOUNT`` is one up
       again, the ID is the grid's, and the frames leave whole in the count
       the model predicts from the one the stop left.
   * - ``top_ahead_late``
     - Port 0 (N = 5, Tc = 2 µs) with three early DetNet frames of 500
       bytes for each boundary. A swap armed for the next boundary and
       disarmed with ``bvalid`` on each clock from ``u-7`` to ``u+6``, then
       forward PTP steps of 9, 185 and 195 ns on each clock from ``u-80``
       to ``u-76``.
     - A boundary that is held or already due when it could first be
       announced is not announced: from a disarm on ``u+3`` the early frames
       reach the MAC on ``u+16`` or later, and after a step no sooner than
       ``s+92``, 12 clocks after a take on ``s+80``. A disarm by ``u-6``
       leaves the normal release. Every early frame leaves whole, and the
       model judges each departure.
   * - ``top_stop_commit``
     - Port 0 (N = 4, Tc = 2 µs, dmin 0) with one 4,000-byte DetNet frame
       for the running cycle, sent just after a boundary, and a stop whose
       ``bvalid`` comes from 30 clocks before the clock ``F`` on which the
       MAC takes its first beat to its last beat on ``F+62``, then a
       restart.
     - Every frame committed before the stop leaves whole (no ``tuser[0]``)
       and is counted as sent, with no drop counted. A frame not committed
       stays queued and is flushed by the restart.

The requirement cases below each take one corner of the requirements through
the top-level ports, on a fixed seed, against the model and the checkers.
After its drain, each case also reads ``FREE_CELLS`` and the accounts, which
must show every cell of the buffer free and every account at 0.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Test
     - Stimulus and checks
     - Model prediction used
   * - ``top_pe_line_rate_64``
     - One DetNet-PE flow and one transit interface, each with a 64-byte
       frame on every clock of its own pipe for four cycles, N = 8. The flow
       has a contract of 3,000 bytes and 60 cells with PE dmin 1 and
       look-ahead 3, and the interface a budget of the same size.
     - Every PE frame placed or over contract. Every target count filled to
       exactly the contract or budget but the last, and the bytes that leave
       per count equal to those placed. ``tready`` low on at most one clock
       in 1,024. The flow's over-contract counter above 0 and equal to the
       model's.
   * - ``top_wrong_pipe``
     - Interface 5, bound to pipe 1, sends transit, PE and best effort on
       pipe 1 and on pipe 3, next to interface 7, which is bound to pipe 3.
       The interface budget fits exactly the frames of pipe 1.
     - Every frame of interface 5 on pipe 3 dropped as wrong pipe, also one
       that would be late. Every other frame leaves. The wrong-pipe counters
       equal the frames sent on pipe 3, and the interface's late, early and
       over-budget counters stay 0, as does the over-contract counter of the
       PE flow on pipe 3.
   * - ``top_swap_occupied``
     - N from 4 to 5 at a swap on every port, at a cycle where both ID
       sequences restart at 0. The cycle before the swap is overfilled, and
       frames for the three cycles after it are sent before it.
     - The clock of the swap from ``PORT_STATUS``, read in turn on every
       port. Boundary drops counted across it and a peak of queue 3 of at
       least that many cells (queue 3 occupied), and frames of queues 0 to 2
       enqueued before it that leave in their cycles after it. Swap
       interrupts without a break of the sequence.
   * - ``top_pool_exhaust``
     - Best effort of 60 to 1,514 bytes from all four pipes whenever a pipe
       runs short, DetNet at 54 % of every port within budgets from the
       reserve rule, reserves of 2,000 cells and a shared pool of 8,384,
       Tc = 10 µs.
     - No admitted DetNet frame lost, no reserve-full drop, best effort
       refused as pool full and at a class threshold, drop counters by
       reason. On each port the best-effort frames sent in equal those sent
       out plus the pool-full and class-threshold drops. ``RESERVE_USED`` and ``SHARED_USED`` read in turn all
       through the run: a reserve never above its size, the pool never
       above its size but for four refused frames, and the pool's peak
       within 5 % of its size.
   * - ``top_reset_detnet``
     - Reset with DetNet queued, frames half through a pipe and a port,
       then a flow table write presented on the first clock after reset,
       which waits for initialization.
     - A fresh model after the reset. The write answered OKAY only after
       initialization, and read back. Traffic again, and no frame from
       before the reset leaves.
   * - ``top_long_random``
     - 20,000 frames of 64 to 9,216 bytes from all four pipes, transit, PE
       and best effort, MAC stalls, PTP steps, a swap to a bank with a
       narrower window and demotion, and a reset after the first quarter.
     - Everything the model predicts, and no flow sending more than its
       byte contract in one cycle. The second part alone stores more cells
       than the buffer holds. The test reports the MAC waits with the wire
       idle and the DetNet frame that ended closest to its boundary within
       400 clocks after one.
   * - ``top_long_random_wait``
     - ``top_long_random`` on seed 90. Of seeds 86 to 91, run with the
       transmit model that kept the allowance through a busy stretch, it has
       the DetNet frame that ends closest to its boundary (a 2,005-byte frame
       on port 3 in count 31, 244 ns before the boundary), and that frame
       started 25 clocks after its MAC held a first beat back with the wire
       idle. With the allowance dropped at the MAC such a frame can be committed
       to end up to the allowance closer to its boundary, inside the guard.
     - As ``top_long_random``. Every MAC wait is reported to the model, so a
       DetNet frame that the waits push past its limit may be dropped at
       departure and is counted as left at the boundary.

In ``top_isolation_flow``, interface 0 sends port 0 twice its budget and
flow 5 of pipe 1 sends port 1 three times its contract of 4,000 bytes,
beside three flows and the other interfaces at 60 %, with N = 4 and
Tc = 10 µs. Every other frame must be admitted in the cycle its sender
chose, and each cycle of the two offenders filled up to the budget or
contract. While the traffic runs, the counter of flow 5 is read over and
over. It must never fall, and each value must lie between the model's count
3 clocks before the read's address goes out and its count when the read
returns. The model counts a drop 8 clocks after the frame's last beat, and
the counter must include it after 11. After the
drain it must be above 0 and equal to the model's count, and every other
flow's counter must read 0. Flow 5
is then bound again to port 1 and sends four frames to port 2, which are flow
port drops, and the unprogrammed last flow of pipe 3 sends four frames to
port 0. Flow 5 must keep its count, and the unprogrammed flow must count its
four frames, because its contracts are 0.

``top_flow_counters`` takes the counters through every pipe. On pipe q the
last flow less q is bound to port q with a contract of three 300-byte frames
a cycle, PE dmin 1 and look-ahead 2, and sends seven frames a round to port
q and one to the next port, over six rounds a cycle apart. Flow 1 of every
pipe sends one frame a round within a large contract. Then flow 2 of pipe 0
sends 400 64-byte frames on consecutive clocks against a contract of 600
bytes, so most of them are dropped one a clock. Each of the offending flows
must count exactly the model's drops, above 0, and flow 1 of every pipe must
read 0. ``top_layout_flow_counters`` runs the same on the layout build over
four rounds, where one frame a round carries the flow index plus 128 and
must be counted with its flow.

``top_mpls_wrong_pipe`` and ``top_mpls_swap_occupied`` run the same cases in
the MPLS-only build, where every PE frame is dropped as PE not built and, in
``top_mpls_wrong_pipe``, the flow counters answer SLVERR.

The MPLS-only build runs ``top_mpls_transit``, ``top_mpls_parse_errors``,
``top_mpls_reference_n3``, ``top_mpls_line_rate_64``, ``top_mpls_reset_mid``
and ``top_mpls_budget_9216`` from ``dv/top/tb_top_mpls.f``. There the model
drops frames of interfaces that read DSCP as IP not built and PE frames as PE
not built.

The layout build (``GT_LAYOUT_BUILD``, 1,024 cells and 128 flows a pipe) runs
``top_layout_transit`` from ``dv/top/tb_top_layout.f``, 40 frames of the
transit mix over every pipe and port. The testbench scales the reserves and
the shared pool of its common setup with the buffer, to 125 cells a port and
375 shared, and gives the model the build's buffer and flow table sizes.

The cases below take rules that meet on one clock through the top-level
ports. Their tasks are in ``dv/top/tb_top_edges.svh``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``top_dwrr_order_109``, ``top_dwrr_order_77``
     - Port 0 alone, Tc 2 us, eight best-effort classes backlogged with
       frames of 109 (77) bytes while its timer is stopped by an N out of
       range, quanta 54 80 232 145 125 234 46 157 (144 97 32 34 155 180 65
       54). The port is started 40 times, so that the first cycle is cut to
       180 ns and more in steps of 5 ns, and runs one more cycle each time.
       Every departure is replayed against the DWRR rules, and every class
       must stay backlogged.
   * - ``top_dwrr_order_109_spread``, ``top_dwrr_order_77_spread``,
       ``top_layout_dwrr_order_77_spread``
     - As above with class c sending frames 8c bytes longer, so that the
       heads of one decision differ in length. The last runs on the layout
       build.
   * - ``top_dwrr_one_room_start``
     - Port 3 alone, Tc 2 µs, allowance 161 ns and lead time 445 ns, eight
       best-effort classes with six 548-byte frames each (quanta 424 1,231
       1,427 2,148 1,763 1,882 1,109 1,812), queued while its timer is
       stopped by an N out of range. Before each stop every class drains and
       one frame of class 7 leaves alone, so that each start finds class 7
       holding the turn with its queue empty and every deficit 0. The port is
       started 120 times with its first cycle cut to 330 ns and more in steps
       of 1 ns. A step is less than the room falls in one clock on the idle
       wire, so in some starts the room of the first decisions passes the
       head length between the look-ahead clock and the decision clock.
       Every departure is replayed against the DWRR rules, and every class
       must stay backlogged through each cut cycle. The log lists the classes
       sent in each cut cycle.

       The test then counts the cut cycles whose end meets a class that holds
       the turn with credit for its next frame, by the replay's smallest
       deficit after the send. Such a cycle either sends that frame as its
       last, after a frame of the same class, or finds no room for it, and the
       class then sends it first in the next cycle. Either way the decision
       after the send judged the class's pending head at the end of the
       cycle. The ports do not show the room, so the test cannot single out
       the starts in which it lies within one clock's fall of the head
       length. Each of the two counts must reach ``+MIN_EDGES``, which is 23
       here, so a sweep that no longer reaches the end of the cycle during
       the first decisions fails.
   * - ``top_dwrr_one_room_end``, ``top_layout_dwrr_one_room_end``,
       ``top_mpls_dwrr_one_room_end``
     - As ``top_dwrr_one_room_start`` on port 0 with 77-byte frames (quanta
       144 97 32 34 155 180 65 54), allowance 123 ns and lead time 400 ns,
       class 3 leaving alone before each stop, and first cycles of 180 to
       299 ns. The cut cycle ends during the first decisions, so the room
       meets the head length at the end of a cycle. Each count must reach
       16. The second and third run on the layout and MPLS-only builds.
   * - ``top_peak_read``
     - N = 4, dmin 1, 1 to 12 DetNet frames of 1, 2, 3, 5 or 9 beats for the
       next cycle. The low word of ``CNT_PEAK`` of that queue is read with
       its address on each clock 0 to 15 after the boundary that detaches
       the queue falls due, twice over, and again 40 clocks later. The cells
       of the model must show in one of the two reads, and neither read may
       show another value than those cells or 0.
   * - ``top_window_decision``, ``top_dscp_decision``,
       ``top_pe_window_decision``, ``top_pe_lookahead_decision``
     - N = 8, one DetNet frame of 60 bytes (64 in DSCP mode) on an interface
       with offset 0 and d = 2, last beat on L. A write of the active bank
       has ``s_axil_bvalid`` on each clock from L - 2 to L + 6, in both
       directions: dmin between 3 and 0, the valid bit of the frame's
       ``DSCP_TO_CYCLE`` entry, PE dmin between 3 and 0 under a PE frame, or
       the PE look-ahead between 7 and 2 with PE dmin 3. The frame must
       follow the old value when bvalid comes after L + 2 and the new one
       otherwise, by its drop counter or, for PE dmin, by the cycle it
       leaves in, and the model is given the value the rule picks.

You run one test with ``make test TESTS=top_transit``. The plusargs of its
line in ``dv/tests.list`` choose the test (``+TEST``), its size
(``+FRAMES``) and its output folder (``+OUT``). The testbench also builds
under Verilator (``--binary --timing --assert``).

Netlist simulation
------------------

``make gatesim`` synthesizes the layout build of ``gt_tcqf_top`` and
simulates the netlist with the kit's cell models and the macro models, without
timing, from unknown values in every register and memory. It is not part of
``make ci``, because the synthesis alone takes about 15 minutes and 6 GB.
``make gatesim-run`` repeats the two checks on the last netlist.

Before the synthesis, ``make gatesim`` runs the netlist test on the RTL of the
layout build (``make gatesim-rtl``, file list ``dv/gate/tb_gate_rtl.f``). The
simulation has four states and no random start, so every register and memory
starts unknown as in the netlist, and the checkers are bound in. A data
register that is not reset, read without its valid flag, shows there within
about a minute. The head slots of the queue manager are such registers (see
the queue manager page, Dequeue and heads).

The reset check ``tb_gate_reset`` (``dv/gate``) first confirms that the
control outputs are unknown before the first clock. It then holds reset for
16 clocks with idle inputs and checks after every clock of the next 200 that
each control output is known: ``tready`` of every pipe, ``tvalid`` and
``tlast`` of every port, the AXI4-Lite ready and valid outputs and ``irq``.
The netlist test runs ``tb_top`` from ``dv/gate/tb_gate_top.f`` with the test
of ``top_layout_transit`` (``+TEST=transit +FRAMES=40``, seed 11), so frames
go in on every pipe and out of every port and are checked against the model as
in RTL simulation. The testbench's own check that every pipe and port output
is 0 from the second clock of reset applies there too.

Both top-level runs carry the output watch ``gt_gate_x_watch``, bound into
``gt_tcqf_top``. It confirms that the control outputs are unknown before the
first clock. From the second clock of reset on, it flags every clock on which
``tready`` of a pipe, ``tvalid`` of a port, an AXI4-Lite ready or valid output
or ``irq`` is unknown, and every valid beat or AXI4-Lite response with an
unknown ``tlast``, ``tkeep``, ``tuser``, response code or read data bit. It
ends with the number of clocks watched. A run passes only when the simulator
exits with 0, the test ends with ``TEST PASSED``, no error is logged and the
watch saw no unknown output.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Figure
     - Result
     - Target
   * - RTL run from unknown state
     - passed, 291 checks, 38 frames checked against the model, 16,223
       clocks watched with no unknown output, 15 s with the build
     - ``make gatesim-rtl``
   * - Layout build netlist
     - 1,590,585 cells, 257,913 registers, 1,610 macros. The layout estimate meets 400 MHz
       with 55 ps to spare.
     - ``make gatesim-synth``
   * - Synthesis run
     - 6 min 51 s on 2 threads (``GATE_CORES=2``)
     - ``make gatesim-synth``
   * - Reset from unknown state
     - passed, 1,801 checks, 19 s with the build of the netlist
     - ``make gatesim-run``
   * - Transit test on the netlist
     - passed, 291 checks. 38 of the 40 frames left and were checked, and 2
       were dropped as the model predicts. 333 s with the build of the
       netlist, 16,223 clocks watched with no unknown output
     - ``make gatesim-run``
   * - Whole run
     - 13 min on two cores beside other work
     - ``make gatesim GATE_CORES=2``

Unit layouts
------------

The layout build is too large to lay out whole, so ``make pnr`` takes
each unit of ``syn/units.list`` through synthesis and the stock
OpenROAD-flow-scripts on ASAP7 as a top of its own, with the settings of
``syn/config.mk`` and the constraints of ``syn/gt_tcqf.sdc`` and nothing given
on the command line. A unit used once per pipe or port is laid out once. The
die of each unit is sized for its pins as well as its cells, because a unit
laid out alone has several thousand ports. The ingress gate is placed at 15 %
utilization, because its port buffers take more area than its 18 cells. The
macros are placed by the flow's own macro placer with a 10 um halo, or in the
buffer and queue managers, whose dies are set by their macros, with 6 um beside
the pin edge and 2 um above and below. After global routing, slew and
capacitance are repaired once more, then hold, then slew and capacitance
again (``syn/global_route_after.tcl``), because the flow's own hold repair
comes after its last design repair and its hold buffers had left a net of
the register block and one of the statistics unit past the slew limit.

A unit passes when all of these hold on its final layout:

* every net is routed, and the router reports no DRC violation, counted or
  not counted, and no net or pin that breaks an antenna rule,
* no pin breaks its maximum slew, capacitance or fanout,
* no setup or hold slack is negative at the slow (WC) or the fast (BC)
  corner, and paths are timed at both (a worst slack of 1e29 ps or more,
  which the timer gives when nothing is timed, fails),
* every register clock pin is reached by a clock, every endpoint is
  constrained, and ``clk`` is timed at the period of ``syn/gt_tcqf.sdc``,
* the final constraints hold exactly the clocks, periods, uncertainties,
  virtual clock source latency and port delays that ``syn/gt_tcqf.sdc``
  states, and no timing exception (false path, multicycle path, maximum or
  minimum delay, disabled timing or case analysis),
* every port but the clock, the power and the ground has its own minimum and
  maximum delay,
* the routed netlist is proved equal to the RTL.

A figure that is missing from the reports fails the unit. The table of all
units also fails when a module that ``gt_tcqf_top`` instantiates is missing
from ``syn/units.list``.

The proof is made in two steps. The synthesized netlist is first proved equal
to the RTL from the end of a one-clock reset, guided by the inner stages that
synthesis writes. The routed netlist is then proved equal to the synthesized
one with every register paired by name, which covers the buffers, resized
cells and hold fixes that the layout adds. Both steps must end with a proof.
An undecided step fails the unit. The proof is made even when the other
checks of a routed unit fail, so the unit table gives a verdict for every
unit that was routed.

``make pnr`` passes only when every unit passes and the synthesized layout
build then passes the netlist runs of ``make gatesim``. You lay out one unit
with ``make pnr TOP=gt_mapper``, and its logs and results go to
``build/pnr/<unit>``. ``PNR_JOBS=2`` runs two units at once, each on half the
cores.
``make -f tools/pnr.mk check OUT=build/pnr/<unit>`` reads the checks of a
finished run again.

Buffer manager unit testbench
-----------------------------

The testbench ``tb_buffer_manager`` (``dv/buffer``) plays every unit around
``gt_buffer_manager``. It drives the four ingress pipes, answers each stored
frame as admission does, commits admitted frames as the schedulers do, sends
dropped frames to the reclaim port as the queue manager does, and takes the
egress beats as the rewriters do. Its model is written from the buffer
manager page. It holds every frame's bytes, so it predicts each egress beat
exactly, and it keeps the cell accounts that admission keeps. Nothing
expected is read from the design.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Job
   * - Pipe drivers
     - One per pipe. Send frames of random bytes with their sideband, with
       random gaps between and inside frames, and keep ``tvalid`` and the
       beat steady until ``tready``. A test can aim a frame's first beat at
       a clock phase (mod 16), or space frame starts.
   * - Admission
     - Pairs each ``frame_valid`` with the frame whose last beat was taken
       ``LAT_WFRAME`` clocks before and answers in frame order, naming a
       queue for an admitted frame. A verdict comes 2 to 24 clocks after the
       last beat (10 in the rate tests), at most one a clock. Each placement
       record must come within ``PLACE_LIMIT`` clocks of its verdict, in
       verdict order, and is checked for the head position, the beats in the
       head cell, one cell for a short frame and a cell count no higher than the
       length-only count. The placement rule is applied to the records of
       short frames: a start in a bank of the queue's last three from that
       lane counts as forced.
   * - Schedulers
     - One per port. Commit admitted frames no earlier than two clocks after
       their placement record, with random tag location, cycle ID, rewrite and
       account, and ``discard`` on a share of them. A test can hold a port's
       commits to build a backlog, or commit one queue's frames only.
   * - Reclaim
     - Sends a share of the admitted frames to ``reclaim`` with their port.
   * - Rewriters
     - Take egress beats with random ``ready``. Every beat is compared with
       the model: data on the kept bytes, ``keep``, ``last``, ``error`` and
       ``meta``. A started frame must not pause, whatever ``ready`` does, an
       offered beat must stay until taken, and the first beat after a commit
       to an idle lane must come within 40 clocks.
   * - Cell accounts
     - Count every allocation and every free per source and account. Each
       free must be one cell, match the account of a frame its source still
       owes cells, and never exceed them. On every clock after
       initialization the sum of ``group_free`` and the cells held must be
       ``BUF_CELLS``. A head cell given out again while its frame was never
       committed, reclaimed or released is an error.
   * - Reset checks
     - ``tready``, ``commit.ready``, ``reclaim.ready`` and ``egress.valid``
       stay low in reset, ``init_done`` rises 32 clocks after reset, and no
       pipe or commit port is ready before it.
   * - Watchdog
     - Ends the test with ``$fatal`` after 20,000 clocks in which nothing
       moved while frames were waiting, or past 2 million clocks.

A test drains at its end and then checks that every account is empty and
that ``group_free`` adds up to ``BUF_CELLS``. Each test prints its progress,
and the rate tests print each port's beats a clock and the wire time of its
frames at 100 Gb/s with 24 bytes of overhead.

You run one test with ``make test TESTS=bm_random``. The test is chosen by
``+test``, and the plusarg ``+frames`` scales it. ``+lengths=small``,
``+ready_pct`` and ``+discard_pct`` change the random profile, and
``+verbose`` prints every commit. The testbench also builds with
``verilator --binary --timing --assert``.

.. list-table:: Buffer manager tests
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks
   * - ``bm_random``
     - 20,000 frames of 60 to 9,212 bytes on random pipes and ports, gaps in
       and between frames, egress ``ready`` at 70 %, 20 % released, 5 %
       discarded, 5 % reclaimed, and 1 % giants of up to 12,000 bytes,
       released.
     - Every beat of every frame, every placement record (a giant keeps
       ``MAX_FRAME_CELLS`` cells), cell conservation on every clock, every
       cell free after the drain.
   * - ``bm_random_small``
     - As ``bm_random`` with 20,000 frames of 60 to 256 bytes and egress
       ``ready`` at 50 %.
     - As ``bm_random``.
   * - ``bm_one_group``
     - Frames arriving at the phases that put every head in group 0 under a
       fixed placement, with commits held, then committed at once with
       ``ready`` high. Three phases: 60-byte frames between 7-beat frames,
       65-byte frames at two phases, and 60-byte frames all at one phase.
     - Each port must reach line rate for its frames. In the last two
       phases, whose frames lie wholly in their head cells, each port must
       also be no slower than the larger of its wire time and three reads
       per bank in 16 clocks for its busiest bank.
   * - ``bm_free_lists``
     - Back-to-back 1,514-byte and 9,212-byte frames on all pipes with
       commits held until every pipe has stalled for 2,000 clocks.
     - The first stall comes with at most the free-list floor and the
       write-lane pools (200 cells a group) free, every group falls that
       low, and no pipe stalls while every group has more free cells.
   * - ``bm_same_slot``
     - The four pipes each send port 0 a 60-byte frame every 16 clocks at
       one phase (design review case 10).
     - The backlog of port 0 stays within 16 frames, and no short frame
       starts in a bank of its queue's last three.
   * - ``bm_fill_read``
     - Pipe 0 sends 480-byte frames every 16 clocks, answered and committed
       as early as allowed, while pipes 1 to 3 fill the buffer and their
       ports commit only while those pipes are stalled (design review
       case 11).
     - Every frame read matches what was written, and pipe 0 stalls only
       while a group is down to what the pools can hold.
   * - ``bm_errors``
     - Single and double errors injected into data, links and free lists,
       each followed by the traffic that writes and reads the entry, and a
       reset after each fatal error.
     - A single error is corrected and pulses ``ecc_corrected`` on the right
       bit. A double data error sets ``error`` on its beat and pulses
       ``ecc_uncorrectable``. A double link error pulses ``ecc_fatal``, sets
       ``error`` on the beats after the head cell and frees only the head
       cell. A double free-list error pulses ``ecc_fatal``. Traffic after
       the reset is clean.
   * - ``bm_reset``
     - Three resets of 1 to 21 clocks in random traffic, each with a beat
       offered on every pipe on the first clock after reset.
     - The reset checks, the offered beats taken only once ``init_done`` is
       high, and the traffic after each reset checked as in ``bm_random``.
   * - ``bm_line_rate``
     - Back-to-back frames of 60, 61, 64, 124, 128, 256, 1,514 and 9,212 bytes
       on all pipes, 85 % released, ``ready`` high.
     - No pipe sees ``tready`` low while it offers a beat, so each takes one
       beat a clock, and one frame a clock at 60 bytes.
   * - ``bm_egress_rate``
     - For each size of ``bm_line_rate``, back-to-back frames from all pipes
       to all ports, stored with commits held (up to 240 a port), then
       committed at once with ``ready`` high.
     - Each port sends its frames within their wire time at 100 Gb/s.
   * - ``bm_adversarial``
     - Arrival patterns that put one queue's short frames in one bank under
       a fixed placement, each stored with commits held: the round robin of
       16 sources at low load and at one frame a clock, a 64-byte and a
       960-byte frame filling every 16 clocks, one DetNet and three
       best-effort frames at the four positions of a window, 133-byte frames
       at one phase, and random phased sources.
     - Each queue of port 0 read alone, and two best-effort queues read
       mixed, within the wire time of its frames. No forced start where
       the lanes are never backed up, at most one in 32 of a queue where
       they are. No ``tready`` low at one frame a clock, and at least 16
       beats in 19 clocks for the 64-byte and 960-byte pattern.

Cycle timer unit testbench
--------------------------

The testbench ``tb_cycle_timer`` (``dv/timer``) drives one ``gt_cycle_timer``
(port 0) with node time, PTP steps, both settings banks, ``port_enable`` and
swap arming, and plays the scheduler's side of ``gt_timer_if`` with
``boundary_ready`` low on about one clock in five. Node time starts at a
random value near 10^12 ns and advances 2.5 ns a clock with a jitter of a few
thousandths of a nanosecond, so that the fraction is exercised.

The model in the testbench computes the grid from node time with ordinary
integer arithmetic in units of 2^-16 ns (``k = floor((T - phase) / Tc)``, ID
``k mod N``). It keeps the boundary count ``b`` itself, advancing it by one
for every boundary it expects, and applies the step, skip, jump and swap rules
of the cycle timer page, with the old schedule running in the old time base
until a derivation ends. It never reads the unit's state. Every boundary taken
is compared with the model on these points:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Point
     - Rule
   * - Clock of a normal or swap boundary
     - Exactly 4 clocks after the first clock whose node time is at or past
       the boundary.
   * - Clock of a skipped or jump boundary
     - The first exactly 80 clocks after the last step clock. Each further
       one rises on the clock after the previous one was taken. The first
       one after a skip that was held when a step's outcome was ready rises
       exactly 7 clocks after that skip was taken.
   * - Clock of a start boundary
     - Exactly 72 clocks after the clock on which ``port_enable`` is first
       seen high. Ports are enabled 3 clocks or more after reset, because
       the start may come later in the first 3 clocks.
   * - ``cycle_id``, ``bcount``, ``flush_mask``, ``resync``, ``n``, ``bank``
     - Equal to the model. A step whose ``k'`` passes ``k + N - 1``, with
       ``k`` counting the pending skips, drops them and gives one jump.
   * - ``running``
     - Still high on the clock on which ``port_enable`` is first seen low,
       and low from the next clock.
   * - ``step``, ``step_delta_ns``
     - One pulse exactly 4 clocks after each ``ptp_step``, with the step
       rounded down to whole nanoseconds.
   * - ``stat.resync``, ``resync_event``, ``swap_event``, ``swap_break``
     - On the same clock as each other where paired, counted against the
       model's jumps, swaps and broken swaps.
   * - ``remain_ns``
     - 0 while ``running`` or ``port_enable`` is low, while ``boundary`` is
       high, and from the clock after a step's outcome until its last
       skipped boundary is taken. Otherwise the model's time left in whole
       nanoseconds, taken at the node time and model state of one of the
       last 14 clocks, because the specification gives no delay (14 clocks
       is what the scheduler allows). Away from boundaries and steps the
       delay must stay the same for the whole run.
   * - ``remain_now_ns``
     - Equal to ``remain_ns`` on the same clock, less the forward steps from
       ``s+5`` to the clock the outcome takes effect, and not below 0. The
       exact difference is seen through whole nanoseconds, so it may be
       1 ns lower. On the outcome clock itself either value is taken.
       The value is also compared with the model's time left less the
       steps, in the same window as ``remain_ns``.
   * - ``remain_commit_ns``
     - ``remain_now_ns`` of the same clock less 13 advances of the node time
       of 4 clocks before (on a step clock the advance without the step),
       rounded down. Because only the whole nanoseconds of ``remain_now_ns``
       are seen, either of the two values that its fraction allows is
       taken. 0 whenever ``remain_now_ns`` is 0, and at least the lower
       value when ``remain_now_ns`` is at its top.
   * - ``ahead``, ``ahead_bank``, ``ahead_len_ns``
     - One clock long, and followed by a normal boundary that falls due 5
       clocks later, or 4 when the prediction from the last advance rounds
       late. No other boundary is announced, a swap point included. A
       normal boundary that
       falls due with every earlier boundary taken and no step, start,
       swap or derivation in the 20 clocks before must have been announced.
       ``ahead_bank`` is the bank in force from that boundary and
       ``ahead_len_ns`` its Tc. An announcement with no boundary after it is accepted only
       with a step within 10 clocks before it or after it.

Steps are placed in mid-cycle, at least several hundred nanoseconds from a
boundary in both time bases, so that the outcome does not depend on clocks
that the specification leaves free.

The bound checkers ``gt_timer_measure_checker``, ``gt_timer_derive_checker``
and ``gt_timer_schedule_checker`` check the split datapath on every clock of
every test that includes the timer. Each candidate time kept
in halves must equal the same sum taken on whole values, a boundary must fall
due exactly when the whole time left is at or below zero, the step measured
in slices must equal the jump less the last advance two clocks earlier, the
dividend formed in slices must equal the snapshot plus the offset less the
phase, the distance must equal the gap plus the step sum when it is
classified, and ``b + 1`` and ``b + 2`` must follow ``b``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - ``timer_enable``
     - Four enables with random N, Tc and phase, each stopped in mid-cycle.
       ``b`` carries on across the stops.
   * - ``timer_extremes``
     - Tc of 2,000 and 20,000 ns with N of 3 and 8, N + 2 boundaries each.
   * - ``timer_step_half``
     - Steps of plus and minus half a cycle at 30 % and 70 % of a cycle
       (kept, stretched and one skipped boundary).
   * - ``timer_step_multi``
     - Steps of 2 to 7 cycles with N = 8, each giving that many skipped
       boundaries on consecutive clocks.
   * - ``timer_step_resync``
     - Steps of more than N cycles forward and of 3 and N cycles back, each a
       jump with every queue flushed and one resynchronization counted.
   * - ``timer_step_restart``
     - A second step 10 to 60 clocks into the derivation of the first. The
       steps add up and are classified once.
   * - ``timer_swap_tc_phase``
     - Six swaps to a new Tc and phase (N changes in the last three).
       ``b`` stays continuous and broken swaps flush every queue.
   * - ``timer_swap_n4_n5``
     - N from 4 to 5 at a boundary where both ID sequences restart at 0. No
       flush beyond the ending cycle's queue.
   * - ``timer_swap_n8_n4``
     - N from 8 to 4 at such a boundary (second review case 12). The timer's
       part is checked: IDs 0 to 3 from the swap on, only the ending cycle's
       queue in ``flush_mask`` and no resync. Queues 4 to 7 are flushed by
       the scheduler's orphan rule, which the top level covers.
   * - ``timer_reset``
     - Resets in mid-cycle and during a step derivation, with the port left
       enabled. The timer is idle and ``b`` is 0 on the first clock after
       reset, and it starts again when enabled.
   * - ``timer_swap_refused``
     - Swaps armed to a bank with N = 2 or Tc = 1,999 ns, and a swap
       disarmed in the cycle before its target. None is made and the bank
       does not flip. A valid swap afterwards is made.
   * - ``timer_disable_step``
     - ``port_enable`` cleared 10 to 60 clocks after a step. The derivation
       is abandoned, no boundary follows, and the next enable starts cleanly.
   * - ``timer_step_skips``
     - N = 8. A step of 3.2 cycles with ``boundary_ready`` held low, so the
       first skip is held and two wait, then a second step while they wait:
       2 and 4 cycles (skips added behind), 8 and 9 cycles (pending skips
       dropped, one jump), a third of a cycle back (cycle kept) and exactly
       7 cycles (9 skips, since ``k'`` is ``k + N - 1``). The boundary after
       the held skip rises 7 clocks after it is taken.
   * - ``timer_step_start``
     - N = 5. A step of -2 to 4 cycles and a third while the port starts,
       from 2 clocks before enable to 70 clocks after it, with every clock
       from 63 to 70. Up to the clock after the start derivation ends the
       start derivation restarts and the start boundary rises 72 clocks
       after the restart, on the grid of the new time. Later steps are
       ordinary steps.
   * - ``timer_stop_boundary``
     - ``port_enable`` cleared on every clock from ``u`` to ``u+8`` of a
       normal boundary and around the start boundary, then set again. A
       boundary is either taken, with ``b`` one up and the ID moved on both
       sides of ``gt_timer_if``, or dropped untaken by both, and exactly 8
       boundaries are dropped by the stops. No boundary or ``ahead`` is shown
       while ``port_enable`` is low.
   * - ``timer_ahead_swap``
     - A swap armed and disarmed on each clock around ``u+3`` of its boundary.
       ``ahead`` never rises once the boundary has fallen due, and a disarm
       by ``u+3`` cancels the swap.
   * - ``timer_ahead_step``
     - Forward steps of 9, 185 and 195 ns on each clock 76 to 80 clocks before
       the next boundary, with even node time. ``ahead`` is raised only on
       the first clock its prediction holds, and never for a boundary that
       has fallen due or is still held by the step.

When a derivation holds forward and backward steps, the specification reads
either as each forward step ("drops by every forward step") or as their sum
("the time left in the present node time"), so ``remain_now_ns`` may follow
either. The testbench does not check a swap reached by
a skipped boundary or a jump, a step during a swap derivation, or a step
whose outcome is ready between a skip being taken and the next one rising.

Queue manager unit testbench
----------------------------

The testbench ``tb_queue_manager`` (``dv/queue``) plays admission on the
enqueue lanes and on ``acct_move``, the four schedulers on the port
interfaces, and the buffer manager on ``reclaim``. Each descriptor carries a
unique head cell, so every descriptor can be followed through the unit.

The model keeps, for every visible queue, the stream of its direct enqueues
in lane order and the stream of lists merged into it. A head that the unit
shows must be the front of one of the two, and it must equal the enqueued
descriptor exactly. For every port the model keeps the dropped heads, the
lists bound for the drop queue, the stale heads and the lists waiting for
their demotion. The testbench answers each demotion as admission would, from
the detached list or stale prefix whose cells match the request, and grants
or denies it at a set rate.

The checks are:

* every descriptor leaves exactly once, by ``DEQ_SEND`` or by ``reclaim``, and
  a reclaimed frame is the next one of a drop list of its port;
* a descriptor enqueued into an empty queue is its head two clocks later;
* a head the model holds is visible within 64 clocks;
* ``tail_overflow`` and the ECC events never rise, and ``blocks_used`` never
  passes 2,256, or 72 plus one block per eight descriptors held plus 136 (a
  partly read block per list, two per slot, the ports' return registers, the
  return queue), and is 72
  once everything has left;
* a flush is done within 400 clocks, half the shortest cycle;
* when traffic stops, ``queue_frames``, ``queue_cells`` and ``queue_bytes``
  match the model after 400 clocks (modulo their widths, because the
  testbench's descriptors are not bounded by a real buffer);
* the cells moved to reclaim per port equal the cells of every frame
  dropped, the demote events equal the lists granted, and the stale drop
  events equal the heads dropped.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - ``qm_random``
     - Enqueues on every lane into random queues, dequeues with all three
       operations, a flush per port every 50 clocks, half of them demoting.
       Queues build up for 15,000 clocks, then drain.
   * - ``qm_aligned_bursts``
     - Each lane enqueues into its own queue on every clock for 3,000 clocks,
       so four tail blocks fill on the same clock every eight clocks
       (design review case 7). Once with the four queues on four ports and
       once with all four on one port.
   * - ``qm_detach_race``
     - Enqueues into a cycle queue on most clocks while it is flushed with
       demotion. The racing enqueues either join the list or stay, in order.
   * - ``qm_demote_denied``
     - Flushes with demotion and heads removed with ``DEQ_DEMOTE``, every
       demotion denied for 15,000 clocks and half of them afterwards.
   * - ``qm_demote_blocks``
     - One frame a cycle into best-effort class 3 and one demoted frame at
       each boundary for 3,000 boundaries. Class 3 is not dequeued for the
       first 2,200 boundaries, as if PAUSE held the MAC, and more slowly than
       it fills afterwards (design review case 25, the block count checked
       on every clock).
   * - ``qm_reclaim``
     - Half of all heads dropped, flushes of several queues without
       demotion, ``ready`` on half the clocks.
   * - ``qm_reset``
     - Four resets in mid-traffic, each followed by enqueues on the first
       clock after reset.
   * - ``qm_top_list``
     - A flush lands on a queue whose head runs empty as its tail block
       waits.
   * - ``qm_detach_waiting``
     - A stale queue is detached on the clock its first tail block waits for
       the RAM.
   * - ``qm_wb_worst``
     - Every visible and drop queue is brought to a full head, a loaded next
       block and seven descriptors in its active block, reclaim held. Then
       every lane closes a block or makes a waiting block urgent on every
       clock for 600 clocks, and every port drops a head. The test prints
       the write-back peak (40 blocks).

The bound checker ``gt_queue_manager_checker`` adds checks that hold on
every clock in every test that contains the unit, the top-level tests
included:

* ``nonempty`` of each visible queue equals a frame count that the checker
  keeps from the registered enqueues, merges, dequeues and detaches, and the
  unit's own ``queue_frames`` equals that count (until ``fatal``);
* one descriptor at a time, picked from the enqueue lanes, is followed
  through its queue, a detach, its slot, a merge, a redirect into a drop or
  stale queue and reclaim. It must leave each list exactly at its place,
  never be popped or placed anywhere else, and leave the unit only from a
  visible queue or a drop queue;
* a port dequeues at most once every two clocks, and never on the clock
  one of its queues moves to its slot;
* the write-back buffer never holds more than 66 unsent blocks, the return
  queue never more than 50 blocks, and ``blocks_used`` never passes 2,256.

The testbench does not check the peak occupancy events, error injection or
the exact clocks of merges.

Admission unit testbench
------------------------

The testbench ``tb_admission`` (``dv/admission``) plays the mappers on the
four decision lanes, the write lanes on ``store``, the buffer manager on
``cell_event`` and the queue manager on ``acct_move``. Each frame's record is
presented 6 clocks before its decision.

The model in the testbench implements the admission page's rules directly: the
order of tests and their reasons, prefix sums over earlier lanes of the same
clock, the charge of every checked request at the end of its check clock and
the refund of a refused one a clock later, frees and allocations landing at
the end of the clock after they are reported, demotions checked after the
four lanes, reclaim moves, the class thresholds from ``alpha_log2``, and the
group floor from ``group_free`` of the clock before the check and the
reserves as they stood three clocks before it. Once
a clock the testbench compares the verdict of each lane (``enq``,
``verdict_valid``, ``release_frame``, the drop and admit events, the
descriptor and the queue), ``grant`` and ``deny``, and every account output
with the model. Except in ``adm_group_floor``, every group is reported as
free, so the floor never refuses.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - ``adm_four_pipe_limit``
     - Four requests a clock on one reserve and on one class at their limits
       (design review case 9). Passes only if some requests were refused on
       cells that a refused earlier lane charged.
   * - ``adm_refund_timing``
     - A refused request followed by probes one, two and three clocks
       later, on a reserve and on the shared pool.
   * - ``adm_free_timing``
     - An account at its limit, a free, and probes one and two clocks after
       the free.
   * - ``adm_pool_exhaust``
     - Best effort on four pipes fills the shared pool while every reserve
       is empty. No reserve is ever charged.
   * - ``adm_alpha``
     - Class thresholds at alpha codes 0 (1/64), 3, 6, 9 (8) and 15 (acts as
       9).
   * - ``adm_reserve_full``
     - DetNet on four pipes over reserves of 200 and 0 cells.
   * - ``adm_random``
     - Everything at once, with mapper drop reasons, a disabled port, random
       frees and demotion and reclaim moves.
   * - ``adm_reset``
     - Six resets in mid-traffic, each followed by records in the first clock
       after reset.
   * - ``adm_group_floor``
     - Reserves filling and draining while every group's free count moves
       within 40 cells of the group floor. Passes only if some best-effort
       frames were refused by the floor alone.
   * - ``adm_align``
     - One frame in 20 loses its decision and one in 20 its record. A record
       alone is released, a decision alone gives no verdict, and
       ``align_error`` pulses once on each clock with such a frame.

The three unit testbenches compile the default build with its bound
checkers, so each unit's own assertions run in every test. Each unit test
runs in a few seconds under the simulator. You run one with
``make test TESTS=timer_step_half``, or every test of a unit with
``make test TESTS="$(grep -o '^adm_[a-z_]*' dv/tests.list)"``.

Egress unit testbench
---------------------

The testbench ``tb_egress`` (``dv/egress``) joins the cycle timer, the
scheduler and the rewriter of one port, and plays the queue manager, the read
lane (a fixed latency of 24 clocks, then one beat a clock) and a MAC that
drains at line rate. Its expectations are written from the egress page: the
bytes of every frame at the MAC with its TC, DSCP and IPv4 checksum, the
count every DetNet frame leaves in and the end of its last byte before its
boundary, the wire time returned for each frame taken or dropped at
departure, the aborts after a forward step, DWRR shares, and the pacing of
best effort by the busy time, in which the allowance covers a frame only
until its first beat is taken. It follows every beat through the
rewriter's stages and output buffer, including an early frame held in the
third stage until the boundary into its cycle, so it knows which frame a
departure drop or a MAC take belongs to, and it reports how many DetNet
frames were committed before the boundary into their cycle. At the end it closes the MAC, lets
the last events arrive and checks that every frame the MAC saw is counted
once as sent.

An early frame is followed through the third stage by the release that
the scheduler shows on ``depart``, registered once more as the rewriter
does. Released ahead, it moves on without the hold in front of the last
stage, and can end before its boundary is taken. Its wire start is then
judged at the end of the test against the clock on which its boundary fell
due, found from the node times of the clocks before the boundary was
taken. In a test without PTP steps or a read lane held across a boundary,
the first early frame of every boundary but a swap point, which is not
announced, must be taken by the MAC on that clock or the one after.

Every ``REWRITE_CYCLE`` frame is judged as its first beat enters the last
stage. With ``K`` the wire time the bench's MAC has left, ``U`` the frames
that passed this point and whose first beat the MAC has not taken, and the
room the time to the boundary less the guard and four clocks of drain, a
frame whose ``K + U + W`` passes the room by more than 6 ns (two clocks of
reporting and 1 ns of rounding) must be dropped at departure. The
scheduler's room is never longer than the bench's, so this holds whatever
the margin. From a PTP step until the boundary after next the bench does not
know the boundary times and judges no frame. An early frame's room is the
time to the end of the cycle it waits for, or at least Tc less the guard
and four clocks of drain, which is never less than the room the egress
page gives it while the release is open. The bench also counts the drops
due that the frames ahead decide, where ``K + W`` stays below the room by 40
ns or more, far more than the margin of one clock, the rewriter's register
and rounding.

The pacing model keeps two allowance terms, because the egress page
(Busy time) has the owner case decided on the wire time left on the MAC as
the scheduler reads it when the commit lands, up to four clocks old. A
commit whose allowance exceeds the busy time less four clocks of drain by
up to four clocks of drain may find the busy time covering it in the
scheduler, and then the term keeps its older owner, which reaches the MAC
and clears the term sooner. The high term takes the owner case on the exact
busy time of the clock after the decision, and bounds a send from late. The
low term takes it only when the busy time read four clocks of drain high
agrees, and bounds a send from early and from ending past the guard. With a
single term on the exact busy time the bench reported sends up to 47 ns
past the lead time at 240 ns, where the owner case is often within two
clocks of its threshold, and with three clocks instead of four it
reported a send 11.4 ns past the lead time at 200 ns. The low term never
exceeds the high one and its
owner is never newer, so the two bound every order of owner choices.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``tb_egress_steady``, ``tb_egress_mpls_steady``
     - DetNet for the next three cycles and best effort, in the default and
       the MPLS-only build.
   * - ``tb_egress_mac_stall``
     - The MAC holds ``tready`` low for 3 µs from 4 µs before a boundary,
       behind 30 DetNet frames of 1,400 bytes. Drops must be counted.
   * - ``tb_egress_ptp_step``, ``tb_egress_step_bound``
     - Steps of half a cycle forward and back behind 40 DetNet frames, and
       40 steps of 10 to 40 ns while four-beat DetNet frames leave back to
       back, whose frames ending while the limits read 0 must be aborted.
   * - ``tb_egress_step_release``
     - Tests early frames under a PTP step near the boundary (egress page,
       PTP steps). Before each of 60 boundaries an early frame of 1 to 15
       beats (10 for the steps on ``u-3``) and one of 2 to 4 beats are
       queued for the next cycle, and a step of 1 to 1,004 ns is made on
       one clock from ``u-7`` to ``u+7``, forward and back on each, with
       the node time 0.5 ns past the boundary on ``u`` (announcement on
       ``u-5``) or exactly on it (announcement on ``u-4``). Six more
       boundaries release a frame of 9,212 bytes and step it forward by
       8,000 ns (fits) and 9,500 ns (overruns) on ``u-3`` and on ``u+30``
       (back by 8,000 ns there), forward by 12,000 ns (skip) and back by
       10,600 ns (jump). ``u`` and the announcement come from the bench's
       node time before the step. An early frame must be checked into the
       last stage three clocks after the announcement, or on the clock
       after it reaches the third stage, when that is no later than
       ``s+5`` and ``t0+7`` and the announcement came before ``s+3``, and
       otherwise on ``t0+10``, or on ``s+12`` while a forward step holds
       it, and never on the clock after another first beat. The first frame
       must be taken two clocks after its check. It must be aborted, with
       one abort of reason PTP step, when it ends 20 ns or more past its
       cycle in the node time after the step or a later boundary is taken
       before its last beat, and otherwise sent whole with no abort when it
       ends 60 ns or more before. Every frame behind must be sent. Each
       kind of outcome must occur.
   * - ``tb_egress_swap_lower_n``
     - A swap from N = 8 to N = 4, and a frame of the old N that arrives in
       a queue above the new N.
   * - ``tb_egress_dwrr_shares``, ``tb_egress_pace_24g``,
       ``tb_egress_pace_100g``
     - Best effort of every class at saturation. Shares within 2 %, and over
       six cycles every send between 1,174 and 1,201 ns ahead of its start
       by the pacing model, at 25 and 100 Gb/s. The lower limit is the lead
       time less the nine clocks of stale busy time that the egress page
       allows, one clock from a decision to the commit that the bench sees,
       and 1 ns of rounding.
   * - ``tb_egress_pace_lead260``, ``tb_egress_pace_lead240``,
       ``tb_egress_pace_lead200``
     - As ``tb_egress_pace_100g`` with the lead time set to 260, 240 and 200 ns,
       close to the allowance plus a long frame, where the allowance term of
       the busy time decides when frames are committed. The same limits
       apply around the lead time.
   * - ``tb_egress_owner``
     - Tests that a take of its owner clears the allowance term (egress
       page, Busy time). One best-effort class is sent in bursts of two
       frames, each after the wire has run dry, with the allowance at 600 ns
       and the lead time at 640 ns, so that the first frame of every burst
       owns the term. With frames of 9,000 bytes the term would hold the
       next head back for about 500 ns after its owner is taken. A head that
       starts before the lead time by the high term, less the nine clocks of
       stale busy time and 1 ns of rounding, must be sent within 4 clocks
       (a decision every two clocks, the dequeue register, and one clock for
       the order of the bench's updates). With frames of 200 bytes the term
       stacks over several commits, and every send is checked from early
       against the low term. The test counts the takes of an owner whose
       term would still hold a waiting head back by 50 ns or more, and the
       clocks on which the low term alone holds a head back, and needs 5
       takes with the long frames and 5 clocks with the short ones.
   * - ``tb_egress_depart_ahead``
     - Tests the frames ahead in the departure check (egress page,
       Departure check). On a port with a byte time of 1,000,000 fs, three
       one-beat DetNet frames are queued 790 ns before a boundary, and the
       MAC holds every first beat for a stall of 190 to 300 ns, in twelve
       cycles. After the stall the MAC takes a frame only with less than 20
       ns of wire time left, so the third frame is checked while the first
       is on the wire and the second is presented and not taken. Every
       judged frame must be dropped as described above, and at least 3 drops
       must be decided by the frames ahead. The stall is longer than the 16
       clocks for which the interface page lets a MAC hold a presented beat
       while no frame that it has taken is still being sent, so that the
       frames ahead decide. The test judges the departure rule, which holds for any MAC, and not the
       boundary, which the guard keeps only for a MAC within that bound.
   * - ``tb_egress_depart_race``
     - One-beat frames after forward steps that land 400 ns before a
       boundary, so that departure drops meet MAC takes on the same clock.
   * - ``tb_egress_stale_heads``, ``tb_egress_stale_heads_13``
     - Stale heads of the old cycle and DetNet commits held by the read lane
       across a boundary, on seeds 11 and 13. Seed 13 ends with a frame whose
       last beat the MAC takes on the last clock of the traffic.
   * - ``tb_egress_dwrr_room_109``, ``tb_egress_dwrr_room_77``
     - All eight best-effort classes backlogged with 109-byte frames (quanta
       54 80 232 145 125 234 46 157) and with 77-byte frames (quanta 144 97
       32 34 155 180 65 54) while the port is stopped, then started with
       Tc = 2 µs. Every decision is replayed against the DWRR rules. A
       decision is made only once a head fits, and every head of a decision
       is judged against one room (egress page, Decision pipeline), so every
       head of the one length is eligible in it. The room of the decisions
       may fall between two clocks only by the frame committed on the clock
       before plus 40 bytes of rounding, so that no commit is counted twice
       (egress page, Transmit model).
   * - ``tb_egress_detnet_edge``
     - One DetNet frame of 60 to 1,460 bytes for the current cycle on an idle
       port, Tc = 2 µs, guard 47 ns and allowance 123 to 183 ns, enqueued on
       each clock around the last clock at which it fits. It must be
       committed exactly when ``S + W <= R - G`` allows, and
       ``a_detnet_fits`` must stay silent on every commit that meets the
       rule. Both sides of the edge must be reached.
   * - ``tb_egress_port_stop``
     - One DetNet frame of 60, 100, 1,500 or 4,000 bytes sent right after a
       boundary, with ``port_enable`` cleared on every clock from its dequeue
       to past its last beat. A committed frame must leave whole and be
       counted once as sent. A restart at once must abort or discard a frame
       still in the rewriter when the start boundary is taken, and a commit
       held by the read lane past the end of its cycle while the port is
       stopped must be dropped at departure (egress page, Boundary latency).
   * - ``tb_egress_one_room_start``
     - All eight best-effort classes backlogged with 548-byte frames (quanta
       1,090 1,031 1,087 1,048 1,063 1,090 1,071 1,012, each below two
       frames) while the port is stopped, then enabled 556 to 563 ns before
       a boundary of the grid, with Tc = 2 µs, allowance 200 ns and lead
       time 400 ns, in 128 trials. The first decisions meet an idle wire,
       where the allowance term holds the room falling by about 31 bytes a
       clock, so the room crosses the head length between the look-ahead
       clock and the decision clock. The replay of
       ``tb_egress_dwrr_room_109`` then requires that a class holding the
       turn with a deficit of at least its head keeps the turn and sends. At
       least 4 decisions must meet such a room under the head of the class
       that sent in the decision before.
   * - ``tb_egress_one_room_end``
     - As ``tb_egress_one_room_start`` with 77-byte frames (quanta 150 153
       147 151 149 152 148 153) at the end of a cycle. In each of 128 cycles
       the read lane is held for 1 µs, so that the wire runs idle, and let go
       277 to 284 ns before the boundary.
   * - ``tb_egress_one_room_detnet``
     - As ``tb_egress_one_room_end``, with four 77-byte DetNet frames queued
       for the current cycle just before the read lane is let go. A current
       cycle head no longer than the best-effort heads must be sent in every
       decision until the queue is held, and never held in a decision in
       which a best-effort head is found to fit.
   * - ``tb_egress_exact_fit``, ``tb_egress_exact_fit_24g``,
       ``tb_egress_exact_fit_lead600``
     - Tests heads whose length equals the room of their decision (egress
       page, Decision pipeline). Best effort fills each of 240 cycles of
       2 µs with frames of 1,000 to 1,500 bytes, until none of them fits
       and the room holds still on a busy wire. Class 4 keeps a 60-byte
       head with a quantum of 3 bytes, so it takes a turn in every decision
       and another head is always eligible. After 24 clocks of such turns,
       with a room of 150 to 1,500 bytes, the bench queues one head of that
       room's length. The cycles take turns: a best-effort head in class 5
       (quantum 40), a 60-byte frame in class 6 (quantum 3,000) whose next
       head is given the look-ahead's room as it leaves, a DetNet head for
       the current cycle, and a 60-byte DetNet frame followed in the same
       way. Every decision is replayed by the rules of the egress page
       against the look-ahead's room, with the classes passed over credited
       and a deficit cleared when a send leaves its queue empty, and its
       dequeue must follow on the next clock. A head at the room counts when
       judging it one byte short would change what the decision does, and
       the test needs 30 such heads of each kind: the pending head, a
       best-effort head compared ahead and a current cycle queue head
       compared ahead. The settings are 100 Gb/s with lead time 1,000 ns
       and allowance 200 ns, the same at 24 Gb/s (328,000 fs), and 100 Gb/s
       with lead time 600 ns and allowance 150 ns. The room is checked on
       every clock as in ``tb_egress_dwrr_room_109``.
   * - ``tb_egress_credit_next_1500``, ``tb_egress_credit_next_1000``
     - Tests the credit of a class passed over when the next decision finds
       it (egress page, Deficit weighted round robin). Classes 0 and 1 are
       backlogged with heads of 1,500 and 64 bytes (quanta 200 and 32), or
       classes 2, 4 and 6 with heads of 1,000, 480 and 64 bytes (quanta 170,
       96 and 32), while the port is stopped, which then runs 360 cycles with
       Tc = 2 µs, allowance 200 ns and lead time 400 ns. Each time one to six
       classes have been passed over, the guard of both banks is written from
       300 ns down to 47 ns for 8 clocks, so that the room rises between two
       decisions and a long head that was passed over fits in the next one.
       Every best-effort decision is replayed with the bench's own pointer,
       turn and deficits and without the room. Because every head of a
       decision meets one room, the class found must be shorter than every
       non-empty class before it, and those classes are credited, while the
       turn holder can lose a turn that its deficit covers only to a shorter
       head. The test counts the classes found two clocks after a credit, and
       needs a credit for passing over to decide the send at least 16 and 10
       times (design review row 61).

Registers and interrupts
------------------------

The testbench ``tb_regs`` (``dv/regs``) drives ``gt_tcqf_top`` through its
flat ports and checks the register map, the interrupt and the counters
against the interface page. Expected values come from that page (reset
values, field widths, responses, access latencies, interrupt bits) and from
what the testbench itself sent and received, never from the design. The
``BUILD`` value is derived from the build options of the package.

The testbench is made of these parts:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Job
   * - AXI4-Lite master
     - One write and one read at a time, or both at once. Records the clock of
       every address, data and response transfer, so that latencies, the
       order of service and the clock on which a write takes effect can be
       checked.
   * - Address map
     - Every listed address with its access type, reset value, writable bits
       and read latency, and a sample of unlisted addresses in every region.
   * - NPU drivers and MAC models
     - One per pipe and port. Send best-effort and MPLS-tagged DetNet frames,
       and collect every egress frame with its abort flag. The MACs are always
       ready.
   * - PTP source
     - Node time advancing 2.5 ns a clock, with steps on request.
   * - Reset monitor
     - On every clock of every reset but the one at power-up, checks that each
       ``s<i>_tready``, ``m<p>_tvalid``, ``s_axil_*ready``, ``s_axil_bvalid``
       and ``s_axil_rvalid`` is low and that no beat is taken.
   * - Watchdog
     - Ends the test with ``$fatal`` past 2 million clocks, after 100,000
       clocks with no completed access or beat, or when an access gets no
       response in 20,000 clocks.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``regs_reset_values``
     - Every listed address reads its reset value with OKAY and its read
       latency, and the unlisted samples answer SLVERR with 0. Walking ones and
       zeros over one register of each kind, then a value unique to its
       address into every writable register and table entry, read back
       through the field masks. Writes to read-only registers and counters
       answer OKAY and change nothing, writes to unlisted addresses answer
       SLVERR and change nothing (the whole map is read again). Write strobes
       on a plain register and on a table entry, word 0 staging and its
       sharing between entries. A second reset restores every reset value and
       clears the enable and tag mode of every interface entry.
   * - ``regs_irq``
     - Initialization done (bit 11), a corrected single-bit error and a
       double-bit data error (injected into the data memory and carried by a
       best-effort frame, which leaves intact or aborted), a bank swap of ports
       0 and 1 (bits 4 and 5) and a PTP step of ten cycles with N = 4 (bits 0
       to 3 and the resynchronization counters) each set their bit and
       counter. A backward step of 500 ns keeps the cycle and sets nothing,
       and a backward step of ten cycles resynchronizes every port again. ``irq`` is checked on the clock each mask or clear write takes
       effect and on the next. A step with every source masked sets status and
       leaves ``irq`` low on every clock. Clears of one bit leave the others.
       A clear of bit 4 that meets a swap on the same clock leaves the bit set.
       A swap that moves the phase of port 2 by three cycles sets bits 2 and 6
       and counts no resynchronization. A double-bit error in a cell link sets
       bit 10, and reset clears it.
   * - ``regs_mpls_reset_values``
     - ``regs_reset_values`` on the MPLS-only build, where ``BUILD`` shows
       neither the regulator nor IP and the flow-table range answers SLVERR.
   * - ``regs_first_clock``
     - A write and a read of one register issued together on the first clock
       after reset: the write is taken on that clock, answers after 3 clocks,
       and the read returns the written value. A table write on the first
       clock waits for initialization while a read goes ahead. Ingress
       ``tready`` stays low until initialization done shows on ``irq``
       (bit 11 unmasked on the second access). Three resets in
       mid-traffic, with frames on all four pipes held through reset and a
       write or a counter read in flight. After each, the first-clock access,
       reset values, and 80 frames that all leave and are counted.
   * - ``regs_counters``
     - Frames and bytes sent per port and kind against the frames the
       testbench sent and the MACs saw, with low then high reads while port 0
       is sending, and a best-effort frame of 4,000 bytes among them that
       leaves unchanged. Runt, bad-class and port-disabled drops. Late, early and
       over-budget counters of an interface and the matching drops. The peak
       of a cycle queue after ten 60-byte DetNet frames passed through it
       (ten cells), then 0 after its clearing read.
   * - ``regs_handshakes``
     - Write data before its address and the address before its data, each
       answered 3 clocks after the later of the two. A read while a write
       has only its address answers first with the old value. Write and read
       responses, OKAY and SLVERR, held for 12 clocks by ``bready`` or
       ``rready`` low stay unchanged, and the next access offered meanwhile
       is taken only after the held response. A write and a read together,
       on a register and on a counter, are served write first. Throughout,
       ``awready``, ``wready`` and ``arready`` stay low while their access is
       open.
   * - ``regs_drops``
     - Frames for every drop reason that traffic reaches in the default
       build: bad ``tkeep``, giant, bad class, a missing tag and a
       cycle not below N, wrong pipe, disabled interface, PE flow bound to
       another port and PE contract of 0, over budget (two 60-byte frames
       fit a byte budget of 150), late, reserve full, pool full and class
       threshold. Bad-class and PE frames come from every pipe. Every drop counter of every port then reads the count the
       testbench sent for it, and 0 elsewhere. Late frames of one
       interface sent on pipe 1 and, after ``IFACE_PIPE`` binds it to pipe
       2, on pipe 2 are counted once in its late counter. Two frames of
       9,212 bytes leave, and a frame of 9,300 is a giant.
   * - ``regs_errors``
     - ``ERROR_STATUS``, ``ERROR_MASK``, ``HEALTH`` and the three error
       counters at reset. ``INJECT`` code 5, three times and once with bit 4
       set, raises bits 0, 1 and 3 once each, counts one in each counter and
       leaves ``HEALTH`` and ``IRQ_STATUS`` alone. ``irq`` follows every mask
       and clear write of ``ERROR_STATUS`` and ``ERROR_MASK`` on the next
       clock, also while ``IRQ_STATUS`` is clear. Forty one-beat DetNet
       frames through one cycle queue, with the injection armed once the
       first 32 have filled the four blocks that the queue caches: after a
       single-bit block injection all leave in order and bit 8 and the
       corrected counter show one error, and after a double-bit injection
       at least the 32 frames of the cached blocks leave in order, with
       ``ERROR_STATUS`` bit 2, ``IRQ_STATUS`` bit 10, ``HEALTH`` bit 0 and
       one pointer error. Reset clears them all.
   * - ``regs_occupancy``
     - Every occupancy register after initialization, unchanged by writes,
       with SLVERR on the unlisted addresses of the range. The group floor
       follows its formula from the settings and ``RESERVE_USED``. Thirty
       one-beat DetNet frames waiting for a later cycle are charged 30 cells
       to their port's reserve and missing from the free cells.
       ``BLOCKS_USED`` reads 72 after initialization, 75 with the thirty
       frames queued and 72 again once they have left. Best effort
       of one class behind a stalled MAC is charged equally to
       ``SHARED_USED`` and its ``CLASS_USED``, and the free cells make up
       the rest of the buffer. ``IN_FLIGHT`` reads 0 at every quiet point,
       and every account returns to 0 once the frames have left. Then, with
       no reserve, the whole buffer as shared pool and every MAC stalled,
       1,500-byte frames with pauses inside them fill the buffer until the
       pipes stall. The free, charged and in-flight cells then make up the
       buffer, the class accounts sum to ``SHARED_USED``, and once the MACs
       run again every frame that went in has left or is counted as pool
       full or over its class threshold.
   * - ``regs_reset_held``
     - Reset 300 clocks into initialization, with an interface table write
       waiting for it. After reset the first-clock write and read complete,
       initialization runs again and sets bit 11 once, and the waiting
       write never reaches the table. Then resets while a write response,
       and then a read response, is held by ``bready`` or ``rready`` low:
       the reset monitor sees every valid and ready low, and the first-clock
       access gets its own response.
   * - ``regs_flow_tables``
     - Flows 0, 1 and the last of every pipe: both contracts of both banks
       and the binding read 0 after initialization, and read back what was
       written after word 0, word 1 and binding writes. Word 1 and binding
       writes and every read answer in 5 or 6 clocks without PE traffic,
       and a word 0 write in 3. Word 0 staging is shared across pipes.
       Bindings past the last flow and the unused parts of each pipe's range
       answer SLVERR with 0. Reset restores every picked flow.
   * - ``regs_health``
     - A double-bit error in a descriptor block sets ``HEALTH`` bit 0,
       which stays set after ``ERROR_STATUS`` is cleared and is cleared by
       reset.
   * - ``regs_boundary``
     - Twenty DetNet frames of 1,000 bytes for one cycle of a port running
       at 10 Gb/s, which sends 5 to 12 of them in that cycle. With demotion
       at the boundary the rest leave later in order with the demotion TC,
       and with drops they never leave. The DetNet and demoted frame and
       byte counters, the demotion counter and the boundary drop counter of
       the port match the frames seen at the MAC, and no other port counts
       a demotion.
   * - ``regs_flow_counters``
     - Over-contract counters per PE flow. Flows 0, 1 and the last of every
       pipe read 0 after initialization, in 6 clocks, and the flow past the
       last answers SLVERR to reads and writes. Over-contract drops of 60-byte
       PE frames on all four pipes, with pipe 1 taking one frame a clock for
       over 600 clocks, first of one flow and then of two, three and four
       flows in turn and at random, so that drops of one flow meet one to
       four clocks apart. Two counters preloaded near 2\ :sup:`32` carry
       into the high word. Every counter then reads the drops that the
       testbench sent for it, flow port drops of the same flow are not
       counted, and the drop counter of port 0 for reason 8 holds the sum.
       Reads, ignored writes and binding writes leave the counts. A drop
       shows in a read whose address is taken 11 clocks after its last
       beat, and reset clears every counter, the preloaded ones included.

You run one test with ``make test TESTS=regs_irq``, and each takes under a
minute in the simulator. The testbench also builds under Verilator for
coverage.

The interface page leaves some points open, and the testbench does not check
them: the write
latency of a counter (the writes take the counter's read latency), the value
a peak reads after a clearing read while its queue is still occupied, and
the drop reason under which an aborted frame is counted. Apart from the
counters that ``regs_counter_high`` and ``regs_flow_counters`` preload, every
counter stays far below 2^32 in a test, so the high-word latch holds 0 there,
and the testbench checks only that the high word reads 0 and that low words
move forward.

Formal proofs
-------------

``make formal`` proves the FIFO, the read-modify-write pipeline and the
SECDED code at small sizes with SymbiYosys, where a random test can miss a
rare interleaving. Each proof has a folder in ``formal/`` with its ``.sby``
file and a harness module that instantiates the unit unchanged and holds the
properties as immediate assertions under ``FORMAL``, because the proof front
end reads only those. The same properties are written as concurrent
assertions in the unit's bound checker, so every simulation that uses the
unit runs them too. The script ``formal/run_proofs.sh`` runs one task per
core, the longest first, and fails unless every task ends in a pass, so a
time-out, a crash or an undecided result fails the target. Each process of a
task may use 600 seconds of processor time, and the task 2,400 seconds of wall
time, so that the other CI streams sharing the cores slow a proof without
failing it. Results and
logs go to ``build/formal``.

The FIFO and pipeline proofs are unbounded (``abc pdr``), so a pass holds
for every clock after reset. Their harnesses start in reset and then let
reset, every input and the RAM contents take any value, within the interface
rules of the unit's specification. The SECDED proofs are combinational and
run on ``smtbmc bitwuzla``, which proves them for every data word and every
pair of bit positions. The 49 tasks together take about 15 minutes of
processor time, most of it in the queue manager, write lane and scheduler
tasks. The two mapper tasks add about 25 seconds.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 14 24 50 12

   * - Unit
     - Sizes (tasks)
     - Properties
     - Run time
   * - ``gt_fifo``
     - Flops: depth 3 and 4, 2 bits. RAM-backed: depth 2, 4 and 5.
     - Two words picked at any pushes leave in order, with their values,
       exactly once, and are offered as soon as they reach the head.
       ``count`` equals pushes less pops and stays within ``DEPTH``.
       ``push_ready`` and ``pop_valid`` follow ``count`` exactly and are low
       in reset, and an offered word is held until it is popped.
     - 3 s (flops), 20 to 40 s (RAM)
   * - ``gt_rmw_pipe``
     - Depth 4 with ``STEAL_AFTER`` 0 and 2, depth 8 with 3, 2 and 3 bits.
     - Each request and each table access is answered exactly two clocks
       after its slot, with its address. For one entry chosen at start, the
       read data and a table read always equal the last value written by an
       update or a table write, across resets. ``req_ready`` drops only for a
       table access, a held access is served within ``STEAL_AFTER`` clocks,
       and a stolen slot is followed by ``STEAL_AFTER`` ready clocks.
     - 1 to 3 s
   * - ``gt_secded_enc``, ``gt_secded_dec``
     - Data widths 4, 14, 16, 52 and 64.
     - Any data word decodes unflagged. Every single-bit error of the code
       word, check bits included, is corrected and flagged as single. Every
       double-bit error is flagged as uncorrectable and not as single.
     - 2 to 6 s, about 40 s at 52 and 64
   * - ``gt_qm_queue``
     - One visible queue, blocks of 2 descriptors, a store of 16 blocks with
       links, the queue's four head RAM slots, descriptors of 4 bits, 2
       enqueue lanes, block reads landing four clocks after their grant.
     - Bounded to the first 13 clocks: two tagged descriptors, entered on
       any lanes, leave the queue by a dequeue exactly at their place in
       order, exactly once, or leave with a detach, with block reads granted
       at any time (``k2_order``). Bounded to the first 16 clocks, with reads
       granted on the port's turn every fourth clock and a dequeue at most
       every second clock: the frame count equals the descriptors placed
       less those dequeued, and the queue shows a head on exactly the clocks
       it holds frames (``k2_heads``). Covers of how far the bounds reach
       (``k2_reach``).
     - 29 s (heads), 23 s (order), 4 s (reach)
   * - ``gt_queue_manager``
     - 2 pipes, 2 ports of 4 queues, blocks of 2 descriptors of 4 bits,
       64 blocks, a write-back buffer of 12 entries.
     - Bounded to the first 6 clocks, for every input within the rules of
       the scheduler and of admission: a followed descriptor leaves every
       list at its place, exactly once, through enqueue, dequeue, drop,
       reclaim and detach, the counts hold, and no queue that holds frames
       reads as empty. See the tasks below.
     - 52 s and 76 s, 34 s and 79 s (reach)
   * - ``gt_admission``
     - The formal build (16 cells, accounts of 7 bits) with 2 ports and 2
       best-effort classes, and an enqueue 5 clocks after the decision. The
       enqueue ring and the placement record FIFOs are one-word stand-ins.
     - Every account (in flight, reserve, shared pool, class, reclaim)
       equals a ledger of the cells charged at the check, refunded at a
       refusal, corrected at the enqueue, allocated, freed and moved on the
       unit's interfaces. Every charged request, and no other, is admitted
       or refused for its accounts, and every demotion gets exactly one
       answer. Unbounded for up to four decisions, four enqueues and nine
       frees a clock, frames up to the frame limit, account moves among
       them and any configuration: every account by k-induction of depth 2
       on proved lemmas, the answers by k-induction of depth 6. See the
       tasks below.
     - 17 s (lemmas), 8 s (in flight), 17 s (reserve), 8 s (shared),
       25 s (class), 6 s (reclaim), 8 s (answers), 9 s (reach), 38 s
       (frames), 38 s (moves)
   * - ``gt_mapper``
     - Full size. The boundary count of each port starts at any of its
       2\ :sup:`32` values and advances by at most one a clock, with N from 3
       to 8.
     - Bounded to the first 11 clocks (reset on clocks 0 and 1, frames parsed
       on clocks 3 to 5 decided on clocks 8 to 10): for one (interface, port)
       and one target count chosen at start, a frame is forwarded only if it
       fits the budget of its bank beside the bytes and cells already
       forwarded to that target, and refused as over budget only if it does
       not (``budget``). The target comes from the cycle mapping rules. The
       cover task reaches a second charge of a target on each side of
       2\ :sup:`31` and a refusal above it (``budget_cover``).
     - 20 to 25 s, 4 s (cover)

A RAM-backed FIFO needs more than 4,096 bits, so its tasks use words of 820
to 2,049 bits and drive only the low two. The unused bits carry no state
after optimization, and the proof keeps its small size. The proofs read the
behavioral array of ``gt_ram_1r1w`` and not its macro tiling. The proof front
end does not know ``$onehot``, so the script proves a copy of
``gt_secded_dec`` in which the one use is written as ``$countones(...) == 1``,
its definition in the language standard, and it stops if the decoder ever
holds another use.

In simulation the same properties are these assertions:
``gt_fifo_checker`` compares ``count`` and ``pop_data`` with a queue of the
words taken (``a_count_model``, ``a_pop_order``) and checks
``push_ready`` and ``pop_valid`` against ``count`` (``a_ready_exact``,
``a_valid_exact``). ``gt_rmw_pipe_checker`` keeps a shadow of the whole
table and checks slot timing, addresses, the latest value, lost request
slots and the wait of a table access (``a_rsp_slot``, ``a_rsp_addr``,
``a_rsp_latest``, ``a_cfg_slot``, ``a_cfg_latest``,
``a_slot_lost_to_access``, ``a_access_served``). ``gt_mapper_checker`` keeps
the bytes and cells charged to every (interface, port, target count) since
reset and checks each charge and each over-budget refusal against them
(``a_budget_held``, ``a_budget_refused``). ``gt_queue_manager_checker`` holds the
queue properties for every list of the unit: no lost block
(``a_no_tail_overflow``), frame counts against its own count
(``a_frames_match``, ``a_frames_conserved``), a head on every clock a
visible queue holds frames (``a_never_hidden``), and one followed
descriptor leaving every list at its place through enqueue, dequeue,
detach, merge, redirect and reclaim (``a_order_pop``, ``a_order_lane``,
``a_order_held``, ``a_order_left``). The SECDED properties are
combinational and relate the encoder to the decoder, so they run in
simulation as the checks of ``tb_secded``, not in a bound checker.

The queue proof instantiates ``gt_qm_queue`` around a store that writes
every filled block with its link and the queue's tail block at a detach,
a head RAM of the queue's four slots written by short fills and by landing
reads of the current generation, and a read pipeline that takes the fetch
block on the clock after the grant and lands it four clocks after the
grant. Its environment follows the queue manager's rules: fresh blocks are
free ones, a moved queue takes fewer enqueues on the clock of its move than
a block holds, and a queue is moved again only after a block read's
latency, as its slot must be emptied first. The script proves copies of the
common and queue manager packages in which the descriptor, the block size,
the block count and the counts are small. Merges, the drop and stale lists,
reclaim and the write-back buffer are outside this harness, and the proof
of the whole unit below takes them in at a smaller depth.

The cover task ``k2_reach`` shows what the bounds hold: a block of the chain
read back into the cache on clock 11, a detach with a block read in flight
on clock 8, and a dequeue of a descriptor that came back through the store
on clock 12. The order proof at 13 clocks and the head proof at 16 clocks
therefore reach a block written to the store and read back, and the head
proof reaches the first dequeues from it. Neither property is proved
unbounded.

The proof of the whole queue manager (``qm_queues``, ``qm_flush`` and their
cover tasks) instantiates ``gt_queue_manager`` unchanged and binds its
checker, ``gt_queue_manager_checker``, for two ports. The formal branch of
the checker holds the same properties as immediate assertions
(``f_order_pop``, ``f_order_lane``, ``f_order_left``, ``f_order_held``,
``f_frames_match``, ``f_frames_conserved``, ``f_never_hidden``, the block,
write-back and return bounds, the flush and peak rules of the unit, one
merge a clock, no move from the shared pool, and the reclaim offer held
until it is taken). The checker follows one descriptor at a time from its
enqueue through every list it enters, and the harness gives one descriptor
of the whole trace its own tag (``head_cell`` 3) and lets the checker follow
only that one, so that no other descriptor can be mistaken for it. Every
other descriptor and every input is free.

The script proves copies of the packages made by ``formal/queue/small_qm.py``:
2 pipes, 2 ports with 2 cycle queues and 2 best-effort queues each,
descriptors of 4 bits, blocks of 2 descriptors, 2 merge lanes (a merge never
takes more than a block's room), 64 blocks, and a write-back buffer of 12
entries, a free buffer of 16 and a return queue of 12. The SECDED encoder
and decoder are replaced by stand-ins that pass the data through
(``formal/queue/gt_secded_enc_free.sv`` and ``gt_secded_dec_free.sv``),
because the proof injects no error. The code itself is proved by the SECDED
proofs. With the stand-ins no read raises ``ecc_double`` or ``fatal``, so a
read of a word never written, which the unit must never make, is not hidden
behind ``fatal`` and would show up as a broken list.

The harness keeps the rules of the scheduler and of admission. A port
dequeues at most every second clock, only a queue that shows a head, drops
and demotes only cycle queues, never dequeues a queue it is flushing, and
flushes again only with or after ``flush_done``. A demotion is answered on
the next clock, with any answer, and ``reclaim.ready`` is free. A queue
takes at most one enqueue a clock, fewer than a block holds, as the four
lanes into blocks of eight descriptors do at full size, and the unit holds
at most as many frames as the buffer has cells (16). Reset is held on the
first clock only.

.. list-table:: Queue manager proof tasks
   :header-rows: 1
   :widths: 20 50 30

   * - Task
     - Inputs and reach
     - Result
   * - ``qm_queues``
     - Enqueues, dequeues with ``DEQ_SEND`` and ``DEQ_DROP``, reclaim. No
       flush and no demotion. ``qm_queues_reach`` reaches the followed
       descriptor sent (clock 3) and reclaimed from the drop list (clock
       5), a filled block written back (clock 3) and a finished block freed
       (clock 5).
     - Bounded to the first 6 clocks (0 to 5). 52 s, and 34 s for
       ``qm_queues_reach``
   * - ``qm_flush``
     - Every operation, flushes and demotions included.
       ``qm_flush_reach`` reaches a detach (clock 4), a slot's block read
       back (clock 11) and a merge (clock 13).
     - Bounded to the first 6 clocks (0 to 5). 76 s, and 79 s for
       ``qm_flush_reach``

The bounds hold the first sends, drops and reclaims of the followed
descriptor, the first filled and finished blocks and the first detach, but
neither reaches a merge, and no visible queue reads a block back from the
block RAM within 16 clocks, because a queue caches its first four blocks
and takes one descriptor a clock. Read-back into a visible queue is
reached by ``k2_heads`` and ``k2_order`` above, and merges are checked by
the same checker in every simulation of the unit. Every step of the bounded
run is slower than the one before, so a deeper bound does not fit the time
of ``make formal``: ``qm_queues`` bounded to 8 clocks used up its 600
seconds of processor time on clock 7.

The admission proof drives every input of ``gt_admission`` from a free
input of its harness, holds reset for the first three clocks and keeps
stream lengths within the frame limit. The enqueue ring is replaced by one
word that returns the last word written, and each placement record FIFO by
one entry fed from free inputs. Every ring word is built from one decision,
so an enqueue still pairs a queue, a length and its charge, and a record
can carry any placed cell count at any enqueue. The ledger is the bound
checker ``gt_admission_accounts_checker``, which follows the timing of the
admission specification (Charges and refunds, Account moves) and runs in
every simulation that contains admission (``a_inflight_ledger``,
``a_reserve_ledger``, ``a_shared_ledger``, ``a_class_ledger``,
``a_reclaim_ledger``, ``a_admit_charged``, ``a_charged_answered``,
``a_demotion_answered``). The accounts are compared modulo 2 to the power
of the account width.

The admission proof runs on a copy of the common package with 2 ports, 2
best-effort classes, ``LAT_DECISION`` of 4, ``PLACE_LIMIT`` of 2 and
``LAT_ENQUEUE`` of 9. An admitted frame then reaches its enqueue 5 clocks
after its decision, and the enqueue schedule is short enough for an
induction of depth 6. At the full ``LAT_ENQUEUE`` an induction fails on the
enqueue schedule, which only an assertion inside the unit could strengthen,
and with ``LAT_ENQUEUE`` of 7 a depth of 5 is still too short. The four
pipes, the nine free sources and the account moves are those of the full
unit. The harness keeps two rules of the neighbouring units. Every free and
every allocation is reported as one cell, as the buffer manager does, and
no decision carries a refusal reason of the account checks, which only
admission gives. Reports of several cells on one source and those reasons
from the mapper are therefore checked in simulation only.

The ledger and admission keep their accounts with the same charges,
refunds and events, but they reach them through different pipelines, so
an induction on the ledger assertions alone must rediscover how each
pipeline stage of admission matches the ledger's copy of it. The harness
states these matches as lemmas (``f_lemma_*``), and the
``accounts_lemmas`` task proves them together by k-induction of depth 2.

.. list-table:: Admission lemmas
   :header-rows: 1
   :widths: 30 70

   * - Lemma
     - Match
   * - ``f_lemma_record``, ``f_lemma_enable``, ``f_lemma_charge``
     - The frame-end delay, the port enables and the charges of the check
       stage equal the ledger's.
   * - ``f_lemma_check``, ``f_lemma_verdict``
     - A lane is charged in the check stage exactly when the ledger holds
       its request. In the verdict stage a lane is admitted or refunded
       (never both) exactly when the ledger holds it, with the same kind,
       port, class and cells.
   * - ``f_lemma_cells``, ``f_lemma_reserve_hot``, ``f_lemma_class_hot``
     - Each stage's cells equal the cells of its length, and the decoded
       account of a refund is the lane's port and class.
   * - ``f_lemma_ring_word``, ``f_lemma_ring_read``, ``f_lemma_ring_quiet``
     - The enqueue ring's word and the word read from it hold the cells of
       their length one and two clocks after reset is released, and no
       enqueue is due before that.
   * - ``f_lemma_event``, ``f_lemma_returned_pool``,
       ``f_lemma_returned_port``
     - Allocations, frees and reclaim moves waiting for the next update
       equal the ledger's, and so do the enqueue corrections of every
       account.
   * - ``f_lemma_answer``
     - The port, class and cells of a demotion being answered equal the
       ledger's.

Each account task then takes the lemmas and the answers
(``f_admit_charged``, ``f_charged_answered``, ``f_demotion_answered``) as
assumptions (``chformal -assert2assume``) and asserts the ledgers of one
kind of account alone. The lemmas and the answers are proved in tasks of
their own that assume neither the ledgers nor each other, so no proof
rests on what it proves. The ledger sums what returns to an account
(refunds, enqueue corrections, demotion answers) before it subtracts it, as
admission does, so that with the lemmas assumed one step of induction
closes. Summed in another order, the same identity took the solvers more
than 5 minutes for the reserves.

.. list-table:: Admission proof tasks
   :header-rows: 1
   :widths: 22 50 28

   * - Task
     - Inputs and assertions
     - Result
   * - ``accounts_lemmas``
     - Every input within the rules above. The lemmas alone.
     - Unbounded (k-induction of depth 2)
   * - ``accounts_inflight``, ``accounts_shared``, ``accounts_reserve``,
       ``accounts_class``, ``accounts_reclaim``
     - As above. The ledgers of that kind of account (one, one, two, four
       and two accounts), with the lemmas and the answers assumed.
     - Unbounded (k-induction of depth 2)
   * - ``answers``
     - As above. ``f_admit_charged``, ``f_charged_answered`` and
       ``f_demotion_answered`` alone.
     - Unbounded (k-induction of depth 6)
   * - ``frames``
     - At most one decision, one enqueue and one free a clock. Frames of at
       most 192 bytes, so each is charged one cell, with any placed cell
       count. Every port enabled, every ``alpha_log2`` code 6, no account
       moves. Every ledger and answer assertion.
     - Unbounded (k-induction of depth 6)
   * - ``moves``
     - No decisions and no frame ends. Any demotion or reclaim move each
       clock, at most one free a clock, any configuration. Every ledger and
       answer assertion.
     - Bounded to the first 12 clocks, reset included

``frames`` and ``moves`` predate the lemmas and are kept as checks of the
ledger that do not rest on them.

In the ``moves`` task a move can first be asked on clock 3, after reset. By
the timing of Account moves in the admission specification, the window
then holds its answer (clock 4), its effect on the accounts (clock 5), a
free of the reclaimed cells reported on clock 5 (seen on clock 7), and
moves on every clock up to clock 11.

The buffer manager proofs read the formal build of the package, 16 cells in
four groups of four rows. Each takes one part of the unit, drives its
neighbours' side of the cell hand-over from free inputs, and follows one
cell chosen at start (any of the 16) with a shadow of its owner. The
environment hands the part that cell only while no one else holds it. For
the read lane and the walker, a link table chosen at start (any table whose
links point into the next group) stands in for the link RAM.

.. list-table:: Buffer manager proofs
   :header-rows: 1
   :widths: 18 27 41 14

   * - Task
     - Part and size
     - Property
     - Run time
   * - ``free_list_s2``, ``free_list_s3``
     - ``gt_free_list``, two or three free sources, an output buffer of
       two rows.
     - Unbounded (``abc pdr``): a row is handed out only while it is free,
       and the count equals the rows held.
     - 15 s, 33 s
   * - ``read_position``, ``read_position_l1`` to ``_l3``
     - ``gt_read_lane`` as lane 0 to 3, two contexts.
     - Unbounded (``abc pdr``): the lane never reads the position its group
       is written at, and asks no data or link read from the second clock
       of a reset on.
     - 4 to 7 s each
   * - ``read_cells``
     - ``gt_read_lane``, two contexts, commits of up to 8 beats laid out as
       a write lane places them.
     - Unbounded (k-induction of depth 2): the lane frees the chosen cell
       only while a commit that holds it in its chain is in the lane, once,
       never for a discarded frame, and while it holds the cell it is never
       idle. The cell is in exactly one queued commit, context, staged free
       or queued free, and every link read returns to the context that
       asked for it.
     - 18 s
   * - ``reclaim_cells``
     - ``gt_reclaim_walker``, four walks, frames of one to three cells from
       the reclaim port and the four read lanes, link ports idle on any
       clock.
     - Unbounded (k-induction of depth 2): as ``read_cells`` for dropped and
       discarded frames. The cell is in exactly one walk or queued free,
       and the walker takes at most one frame a clock. The walker reads a
       link only in a group whose ``link_idle`` is high, and none from the
       second clock of a reset on.
     - 3 s
   * - ``write_cells``
     - ``gt_write_lane`` (lane 0), pools of two cells, staging of 8 beats and
       4 frames, a cell list of 8 cells and 4 frames, 2 queues a port,
       frames of up to 6 beats.
     - Bounded to the first 20 clocks (0 to 19), which reach the first
       release of the chosen cell: the lane takes the chosen
       cell only from its pool, a link names it only while the pool holds
       it, the frame that wrote that link takes it next and no other frame
       takes it first, a record names it as head only for its own frame, a
       release returns it only from a refused long frame, and while the
       lane holds it, its pool, its frame's stage slot or the cell list is
       in use.
     - 173 s
   * - ``write_quiet``
     - ``gt_write_lane`` as in ``write_cells``.
     - Unbounded (``abc pdr``): the lane asks no bank write from the second
       clock of a reset on.
     - 3 s
   * - ``bank_access``
     - ``gt_buffer_manager`` with its four write lanes, four read lanes and
       reclaim walker replaced by stand-ins, and RAMs whose reads return
       any value.
     - Unbounded (``abc pdr``): no bank is accessed twice in a clock. Every
       lane gets the rotation count ``t`` of the specification, the unit
       writes position ``t mod 4`` only, group ``g`` takes its write
       exactly from write lane ``(g - m) mod 4`` and its reads exactly from
       read lane ``(g - m - 2) mod 4``, no read falls on the written
       position, and a group's link read port serves its read lane or the
       walker, never both.
     - 3 s

Run times are the processor time of each task in ``make formal``, on a
shared machine. Each proof has a cover task (``read_cells_cover``,
``reclaim_cells_cover``, ``write_cells_cover``, 2 to 30 seconds each) that
must reach the chosen cell's round trip through the part: freed by the read lane (clock 6),
freed by the walker from behind the head of its frame (clock 7), and placed
in a frame (clock 8), named by a link (clock 14) and released after its long
frame is refused (clock 19) in the write lane. The write lane's bound of 20
clocks therefore holds the first release of the chosen cell, but not a
second use of it after that release. Later releases rest on
``a_free_owner`` and the drain checks of the unit tests.

The ``bank_access`` proof composes the unit from its own routing and the
proofs of its parts. Each stand-in drives every output from a free value,
except for what the part's own proof above guarantees: a read lane never
asks for the position of the clock (``read_position``), no part asks for
a bank or link read or write from the second clock of a reset on
(``read_position``, ``write_quiet``, ``reclaim_cells``), and the walker
reads a link only where ``link_idle`` allows (``reclaim_cells``). The
harness holds reset for two clocks. A proof of the unit with the real parts
did not reach its solver within 25 minutes, because the 32 contexts of each
read lane and the placement logic of each write lane stay in the cone of
the bank enables. The read lane proofs take two contexts, so the guarantee of a lane
with 32 contexts rests on that smaller proof and on ``a_read_off_write_pos``
in simulation. The cover task ``bank_access_cover`` reaches a clock on which
every bank is written or read and one on which the walker and a read lane
both read links, each on the first clock after reset.

The helper assertions that close the induction (the cell is held in exactly
one place, pointers and counts of the FIFOs agree, a context or walk that
waits for a link is the one the link read serves) hold on every clock as
well, so they are part of what is proved.

Together with the free lists these parts cover every hand-over of a cell:
free list to pool, pool to frame, frame to the queues by its record, queues
to a read lane or the walker by a commit or a drop, and back to the free
list. The wiring of cells between the parts (a refill goes to the lane that
owns the group, a free to the list of its cell's group) is checked in
simulation only, by ``gt_buffer_manager_checker``. Its bank properties
(``a_write_pos_rotation``, ``a_bank_write_owner``, ``a_bank_read_owner``,
``a_link_read_owner``, ``a_walker_link_port``, ``a_bank_once``,
``a_link_port_once``) are those of ``bank_access`` and run in every
simulation of the unit.
A proof of the whole unit with one chosen cell does not fit the time of
``make formal``: a bounded run reached clock 17 in 300 seconds of solver
time, each clock slower than the last, and a cover of the first round trip
was not reached by clock 20.

In simulation the checker keeps the owner of every cell (free list, pool of
one lane, that lane, the queues, one read lane or the walker) and the link
written into each cell, and asserts that a refill takes a free cell
(``a_refill_owner``), a lane takes only from its own pool
(``a_take_owner``), a record, a commit and a drop name only linked cells of
the owner that passes them on (``a_place_owner``, ``a_commit_owner``,
``a_reclaim_owner``), a free comes only from the source that owns the cell
(``a_free_owner``), and a read lane or the walker that has nothing left to
do owns no cell (``a_read_idle_empty``, ``a_walker_idle_empty``). The
shadow owner stops at the first uncorrectable pointer, because the cells
behind it are lost until reset.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL, and the cover
points below, under Verilator. In ``make ci`` it runs beside ``make test``
and beside the proofs and mutants, so that its long build of the register
testbench overlaps the other work.
It runs the tests of ``dv/coverage/tests.list``, a selection of
``dv/tests.list``. In ``make ci`` the test step leaves these tests out, so
that each test runs once, and a failing test fails the coverage step. A
plusarg on a line of that list replaces the test's own
plusarg of that name, so that a long test can run fewer frames, and every
output folder (``+OUT``) is moved under ``build/coverage``. Each file list and
top module is built once with coverage, and every test of that build runs the
same binary with its own seed and plusargs. Builds start in the order of the
list, ``JOBS`` at a time, and the tests of a build start as soon as it is
ready. The list begins with the register testbench, the only full top level
that coverage builds, which compiles on ``JOBS`` jobs while the unit
testbenches build beside it on one.

The list holds every register test, which together reach every unit of the
top level, the egress tests that add lines or cover points of the scheduler
and rewriter, and the cycle timer tests. The top-level testbench is not
built, because a second full top level would double the build time of
coverage, and in a trial four of its tests added about 1 % to the lines and
branches that the register tests reach.

The full top level gives about 65 MB of C++, so the build is set for compile
time. Modules are not inlined, wide words are not expanded, the generated
files are joined into 12 groups because every file pays about a second to
load the precompiled header, and the model is compiled at ``-O1``. The
testbench's own file is compiled at ``-O0``, because its test sequence is one
coroutine that gcc takes several times longer to compile at ``-O1``, and the
run spends little time in it.

Counted RTL
~~~~~~~~~~~

The RTL counted is every file under ``rtl/`` except the bound checkers. A line
or branch of a file that several instances or builds share is hit when any of
them hits it. The MPLS-only build compiles the same files as the default
build, less the PE regulator, and differs from it only in branches on
``PE_EN`` and ``IP_EN``. The default build holds a point for each of those
branches, unreachable there, so the lines and branches that only the
MPLS-only build can run are counted in the total. Coverage builds no
MPLS-only testbench, to stay within the time of CI, so these points (the
parser's drops for PE and IP not built, and the header rewriter's IP fields
left alone) are counted as missed.

Thresholds
~~~~~~~~~~

The target fails when lines or branches are below 90 % of the counted RTL in
total, when a test does not build, times out, or fails without a line in
``dv/known_failures.list``, when a cover point of the tables below is not
measured or never hit, and when an exclusion matches no code or matches code
that a test reached. The figures per unit and per file are reported and not
judged. Every exclusion in ``dv/coverage/exclusions.txt`` names a file with a
line range or a function and gives its reason. Only code that cannot run is
excluded, such as the constant functions that set localparams.

The report in ``build/coverage/summary.txt`` gives the figures per unit folder
and per file, the largest runs of lines never reached and the count of every
cover point, and ``build/coverage/annotated`` holds the RTL sources with their
counts.

Running coverage for a few tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage TESTS="regs_irq regs_counters"`` measures the named tests of
``dv/tests.list`` alone, with the plusargs of the coverage list where it
names them. Cover points are then reported but not judged. A build is kept
when it is newer than its sources and was made with the same options, so a
second run with other tests of the same testbench starts at once.
``python3 dv/scripts/coverage.py --report`` reports again on the data that
the last run left.

Results
~~~~~~~

The figures below are from the coverage stream of ``make ci`` on the RTL of
this page, run by ``.ci/run`` held to two cores (``taskset -c 0,1``) beside
the other three streams. The three builds took 2,992 s and the 34 tests 568 s
of job time, and the stream used 882 s of processor time.

.. list-table:: Line and branch coverage of the counted RTL (``make coverage``)
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - admission
     - 325 of 330 (98.5 %)
     - 91 of 96 (94.8 %)
   * - buffer
     - 949 of 952 (99.7 %)
     - 327 of 330 (99.1 %)
   * - common
     - 87 of 92 (94.6 %)
     - 49 of 56 (87.5 %)
   * - egress
     - 984 of 989 (99.5 %)
     - 290 of 300 (96.7 %)
   * - ingress
     - 492 of 521 (94.4 %)
     - 113 of 124 (91.1 %)
   * - queue
     - 1,056 of 1,080 (97.8 %)
     - 337 of 344 (98.0 %)
   * - regs
     - 493 of 494 (99.8 %)
     - 120 of 120 (100 %)
   * - stats
     - 328 of 330 (99.4 %)
     - 85 of 86 (98.8 %)
   * - timer
     - 425 of 437 (97.3 %)
     - 106 of 108 (98.1 %)
   * - top
     - 5 of 5 (100 %)
     - 2 of 2 (100 %)
   * - Total
     - 5,144 of 5,230 (98.4 %)
     - 1,520 of 1,566 (97.1 %)

All 68 cover points were hit.

The cover points of the top level are written in ``dv/coverage/gt_tb_cover.sv``,
a module bound to ``gt_tcqf_top`` that sees only its ports. Every top-level
and register testbench lists it. The cover properties of the bound checkers
count as cover points too.

.. list-table:: Cover points at the top level
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - ``ingress_frame_cg``
     - A frame starts on each pipe in each class group: best effort (0 to
       7), DetNet-transit, DetNet-PE and an error class (10 to 15). The
       cross of pipe and class has 16 bins.
   * - ``ingress_length_cg``
     - A frame of each length group is taken: under 60 bytes, 60 to 64,
       65 to 1,518, 1,519 to 9,211, exactly 9,212, and over 9,212.
   * - ``c_ingress_stall``
     - A pipe holds a beat that ``s<i>_tready`` refuses after initialization.
   * - ``c_ingress_pause``
     - A pipe pauses inside a frame.
   * - ``c_four_last_beats``
     - The last beats of four frames are taken on one clock.
   * - ``c_reset_mid_frame``, ``c_reset_mid_egress``
     - Reset comes while a frame is half taken on a pipe, or half sent on a
       port.
   * - ``c_egress_stall``
     - A MAC holds ``m<p>_tready`` low while a frame waits to start.
   * - ``c_egress_abort``
     - A frame leaves with ``m<p>_tuser`` set on its last beat.
   * - ``c_egress_back_to_back``
     - A frame starts on the clock after the last beat of the one before.
   * - ``c_axil_write_and_read``
     - A write and a read are presented together and both addresses are
       taken.
   * - ``c_axil_data_before_address``
     - Write data is taken on a clock without a write address.
   * - ``c_axil_partial_strobes``
     - Write data is taken with a strobe clear.
   * - ``c_axil_write_slverr``, ``c_axil_read_slverr``
     - A write or a read answers SLVERR.
   * - ``c_axil_write_response_held``, ``c_axil_read_response_held``
     - The master holds ``bready`` or ``rready`` low against a response.
   * - ``c_axil_first_clock``
     - An access is presented on the first clock after reset.
   * - ``c_reset_access_open``
     - Reset comes while an access has been taken and not yet answered.
   * - ``c_irq_rise``, ``c_irq_fall``
     - ``irq`` rises, and falls.
   * - ``c_ptp_step_forward``, ``c_ptp_step_back``
     - The node time steps forward, and back.

.. list-table:: Cover points of the bound checkers
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - ``gt_header_rewriter_checker.c_hold``
     - A frame's check holds the read lane.
   * - ``gt_header_rewriter_checker.c_abort``
     - The MAC takes a last beat with the abort flag.
   * - ``gt_timer_derive_checker.c_divide_done``
     - A step derivation reaches its result.
   * - ``gt_timer_schedule_checker.c_resync``
     - A boundary is accepted as a resynchronization without a swap.
   * - ``gt_timer_schedule_checker.c_swap``
     - A boundary is accepted with a bank swap.
   * - ``gt_timer_schedule_checker.c_skips_stacked``
     - Pending skipped boundaries reach N.
   * - ``gt_egress_scheduler_checker.c_stale``
     - The scheduler removes a head without sending it.
   * - ``gt_egress_scheduler_checker.c_discard``
     - A commit carries ``discard``.
   * - ``gt_egress_scheduler_checker.c_stop``
     - A port is stopped and runs again.
