# Goji-TCQF

Goji-TCQF is a Tagged Cyclic Queuing and Forwarding (TCQF) egress subsystem for
four 100GbE ports of a router line card, written in SystemVerilog. Frames from
four 512-bit ingress pipes are stored whole in a 4 MiB shared cell buffer,
queued per port in eight cycle queues and eight best-effort queues, and sent on
four egress streams to the MACs, with the outgoing cycle written into the MPLS
TC or the DSCP. Everything runs on one 400 MHz clock.

## Block diagram

```
             s0..s3 (AXI4-Stream, 512 bit)
                        |
                 gt_ingress_gate
                        |
        +---------------+-----------------------------+
        |               |                             |
   gt_parser x4   gt_buffer_manager  <------------------------+
        |          write lanes x4                      |       |
   gt_mapper x4    16 banks, 4 groups                  |       |
   gt_pe_regulator x4   free lists, SECDED             |       |
        |          read lanes x4 ----> gt_header_rewriter x4 --+--> m0..m3
        v               ^                     ^                     (AXI4-Stream)
   gt_admission ---> gt_queue_manager ---> gt_egress_scheduler x4
   (accounts)        64 queues, blocks          ^
                                           gt_cycle_timer x4 <-- ptp_ns, ptp_step

   gt_register_block (AXI4-Lite, irq)  +  gt_statistics (64-bit counters)
```

## Features

These work in the default build and are exercised by `make test`:

- Four ingress pipes, each taking one beat a clock for back-to-back frames of any one size from 64 to 9,216 bytes other than three beats, one 64-byte frame a clock included. Three mixes stay below one beat a clock, as the buffer manager specification states: three-beat frames back to back (0.75), three- and two-beat frames alternating (5/6), and a short frame with a long one filling exactly 16 clocks (16/17).
- Parser for up to two VLAN tags, up to four MPLS labels with the cycle in the TC at the interface's label depth, and IPv4 or IPv6 DSCP through each port's DSCP-to-cycle table, with runt, giant, bad `tkeep`, bad class and missing-tag drops.
- Mapper with the cycle offset per (interface, port), the [dmin, dmax] window with late and early drops, interface-to-pipe binding, and per-(interface, port, cycle) byte and cell budgets charged with the length-only cell count.
- PE regulator with 1,024 flows a pipe, per-cycle byte and cell contracts in both banks, placement in the earliest cycle with room within the look-ahead, and epoch tags with a scrubber.
- Admission with per-port DetNet reserves, the shared best-effort pool with per-class dynamic thresholds, the charge-then-refund rule for same-clock requests, a per-group floor, and an enqueue at a fixed 96 clocks after the last beat with the descriptor completed from the write lane's placement record.
- Buffer manager with 16 banks on the four-clock window rotation, four write lanes and four read lanes, free lists, reclaim, SECDED on data, links and free-list entries, and error injection. Short frames (one to three beats) are staged until their verdict and spread over the banks by a per-(lane, queue) history, so every queue is read at line rate whatever bank its frames arrive for. The unit registers its reset at its boundary, with a copy for each lane and free list, so no logic cone or output starts at the reset port, and it enters and leaves reset one clock after `rst_n`.
- Queue manager with 64 queues kept as chains of 8-descriptor blocks in the block RAM, with only pointers, counts, the tail block being filled and two head descriptors per visible queue in flops. Head blocks are cached in per-port head RAMs, and the write-back buffer keeps its block data in RAM. Every descriptor block is SECDED-coded once when it fills, and the code word is kept and decoded on every read in the write-back, head and block RAMs alike, with error injection into each. Four enqueues a clock go into any mix of queues, four into one queue included. A detach hands over pointers only, a merge re-appends through the target's tail block, and block reads are granted by urgency, so a queue that holds frames never reads as empty under four ports dequeuing every two clocks. Like the buffer manager, it registers its reset at its boundary, in twelve copies kept apart in synthesis.
- Cycle timer per port with phase, Tc from 2 to 20 us and N from 3 to 8, PTP step handling (stretch, skipped boundaries, resynchronization) and the shadow swap. Its running times are kept in halves with a registered carry, so no clock holds more than one carry chain of about 32 bits in front of a compare. It publishes the time left as it will stand on the clock a commit takes effect, and announces each normal boundary 5 clocks ahead, only on the first clock its prediction holds and never once the boundary has fallen due. A boundary held on the clock `port_enable` falls is dropped by the timer and the scheduler alike. It is built from three parts: node time and step measurement, the derivation with its divider, and the time left with the boundaries.
- Egress scheduler per port with boundary ordering, a transmit time model that drains exactly at every accepted byte time and holds the egress latency allowance for a frame only until its first beat reaches the MAC, a margin of one clock on the timer's time left at the commit clock, early commits of the next cycle queue held in the rewriter and released so that their first beat reaches the MAC on the boundary clock (a released frame already on the wire when a PTP step comes near the boundary leaves whole, unless the step makes it overrun its cycle or a later boundary is taken first), the guard (47 ns recommended, derived in the egress page) and lead time, stale-head removal, and DWRR over eight best-effort classes in which a class passed over for time keeps its deficit and is credited its quantum, with a bound on each class's share error over a window and a rule for choosing the quanta in the egress page. While a port is stopped the departure limits are kept and lowered by the drain, so committed frames leave whole unless their own cycle has ended. The read lanes serve committed frames in commit order ahead of reclaim, within a bound of 49 clocks that the allowance register's minimum (123 ns) covers. It is built from the DWRR search, the boundary ordering and the commit path as parts of their own.
- Header rewriter per port with MPLS TC and DSCP marking from the bank active at release, demotion marking, the incremental IPv4 checksum, a departure check of every DetNet frame with the frames ahead that the MAC has not started, aborts, and MAC outputs driven from flops.
- AXI4-Lite register block with both table banks, swap control, interrupts, error injection, 64-bit counters, buffer occupancy registers (free cells per group, reserve, shared, per-class and reclaim cells, cells in flight, descriptor blocks) and error causes with their counters and a health register, and a 64-bit over-contract counter for each of the 1,024 PE flows of every pipe, held in RAM behind an increment pipeline that takes one drop a clock per pipe. The register map is in [doc/interface.rst](doc/interface.rst) and the C header in [sw/gt_tcqf_regs.h](sw/gt_tcqf_regs.h).
- The MPLS-only transit build (`rtl/gt_tcqf_mpls.f`) leaves out the PE regulator and IP support, and passes lint, elab and its tests.

The specification is in `doc/`: one page per unit, the interface page, the verification plan and the design review table.

## Measured results

Each figure below names the make target that measured it. All simulation figures come from fixed seeds listed in `dv/tests.list`, and every top-level test and the chain run with the recommended guard of 47 ns.

| Requirement | Target | Measured | Make target and test |
| --- | --- | --- | --- |
| DetNet at 50 %, best effort at 200 %, frames 64 to 9,216 bytes on four pipes | no admitted DetNet frame lost, last byte before its boundary | 2,782 admitted DetNet frames, none lost, worst margin 4,200 ns before the boundary | `make test`, `top_target_load` |
| Three chained instances, Tc = 4 us, N = 4, link variation 0.45 Tc, 0 % best effort | latency spread at most 2 Tc plus one 9,216-byte serialization (8,739 ns) | 4,901 ns | `make test`, `top_chain_be0` |
| The same at 200 % best effort | 8,739 ns | 4,763 ns | `make test`, `top_chain_be200` |
| Link variation 0.45 Tc, N = 4 | zero late frames | 0 late | `make test`, `top_variation_045` |
| Link variation 0.6 Tc | late count equal to the model's | 14 and 14 | `make test`, `top_variation_060` |
| One interface at twice its budget, one flow at three times its contract | others see zero loss and unchanged cycles | zero loss, every other frame in its chosen cycle | `make test`, `top_isolation_iface`, `top_isolation_flow` |
| DWRR under saturation, frames up to 1,518 bytes | each class within 2 % of its share over 50 cycles | every class within 0.9 % of its share, the wire 98.1 % busy | `make test`, `top_dwrr_share` |
| The same with DetNet at 50 % on the port | each class within 2 % of its share | every class within 1.3 % with the test's quanta of 1,536 (c + 1) bytes, which do not guarantee it (see Known issues); within 0.3 % with quanta of 64 (c + 1) and of 48 (c + 3) bytes chosen by the egress page's rule, best effort on 98.3 % of the free time. Every departure of these tests is replayed against the DWRR rules. Under that rule every share of at least 3.5 % is held within 2 % over 50 cycles of 10 us; class 0 of the usual weights (2.8 %) is below it and met by measurement only | `make test`, `top_dwrr_detnet`, `top_dwrr_detnet_quanta`, `top_dwrr_detnet_floor` |
| Best effort fills the time DetNet leaves free | at least 95 % at every frame size up to 1,518 bytes | 96.9 % with 1,518-byte frames, 98.2 % with 64, 98.4 % with 128, 98.3 % with 133 and 98.0 % with random sizes from 64 to 1,518 bytes in the one-bank patterns, 98.1 % beside DetNet at 50 % in `top_dwrr_detnet` | `make test`, `top_bank_pattern_1518`, `_64`, `_128`, `_133`, `_mix`, `top_dwrr_detnet` |
| Short frames of one queue for one bank (design review cases 10 to 13) | each queue read at line rate | 600 64-byte frames of one queue read in 613 clocks against 1,612 of wire time; no admitted DetNet frame lost at the top level | `make test`, `bm_adversarial`, `bm_same_slot`, `top_round_robin_64`, `top_bank_pattern_64` |
| Over-contract drops counted per PE flow | each flow's counter equals the model's, every other flow reads 0 | the offending flow counts 118 of 118 in `top_isolation_flow`; counters on every pipe and in the layout build equal the model, and the register test carries a count past 32 bits | `make test`, `top_isolation_flow`, `top_flow_counters`, `top_layout_flow_counters`, `regs_flow_counters` |
| A PE flow at exactly its contract in 256-byte frames (case 14) | no loss at any arrival phase | 320 frames over all 16 phases, none lost | `make test`, `top_contract_phase` |
| Cell conservation | free + queued + in flight = total | asserted every clock by the top-level checker in every top test, and read from the occupancy registers at every quiet point against the model | `make test`, every `top_*` test |
| Line and branch coverage of the RTL, and the test plan's cover points | 90 % of lines and of branches, every cover point hit | 98.4 % of lines (5,144 of 5,230) and 97.1 % of branches (1,520 of 1,566) over 34 tests, with the lines that only the MPLS-only build compiles counted as missed; queue manager 97.8 % and 98.0 %, egress 99.5 % and 96.7 %, timer 97.3 % and 98.1 %, register block 99.8 % and 100 %, with no exclusion but ten constant functions; all 68 cover points hit | `make coverage` (in `make ci`) |
| Mutants | every one caught, at most two waived | 63 rows across every unit, 36 in control logic: 62 caught by their tests or proofs, 1 waived as equivalent (m04), which is checked for its line but not run. Row m71 was chosen by hand on the queue manager's head RAM bypass of a word read on the clock of its registered write. Rows m65 to m68 were chosen by hand on the fit of a head against its room: the pending head against the decision clock's room, and the pending, look-ahead best-effort and current cycle queue heads one byte short. Rows m69 and m70 were chosen by hand on the DWRR look-ahead's view of a class passed over in the previous decision, with its credit dropped and with the view inverted. Rows m60 to m62 were drawn on the release of early frames after a PTP step, and m63 and m64 were chosen by hand on the departure limits kept across a port stop. m32, the budget slot epoch, is caught by the mapper budget proof with the boundary count left free | `make mutants` (in `make ci`) |
| Formal proofs | proofs pass, bounded ones with their depth | 49 of 49 proofs pass, in 2,193 s on two cores shared with the other streams in the two-core CI run below. Unbounded: FIFO, RMW pipeline, buffer free lists, read position of every read lane, write lane quiet in reset, no bank accessed twice in a clock across the whole buffer manager (lanes as stand-ins), cell ownership of the read lane and of the reclaim walker, every admission account (in flight, reserve, shared, per class, reclaim) and the answers for several events a clock, by k-induction with 17 lemmas. SECDED complete. Bounded: the whole queue manager at two ports at 7 clocks (6 after its registered reset) (order, no descriptor lost or duplicated, counts, never hidden; a descriptor sent and reclaimed, a block written back and freed, a detach), one queue's order at 13 clocks and heads and counts at 16 (reach a block read back from the block RAM), write-lane cell ownership at 20 clocks (reaches the first release), admission account moves at 12, scheduler at 24 (with the DWRR turn and look-ahead), mapper budgets with a free boundary count at 11 (frames 0 to 2 clocks apart) | `make formal` (in `make ci`) |
| Timing at 400 MHz, ASAP7 slow corner, full default build | no negative slack | met with 55 ps to spare in the layout estimate, latest path from admission's DetNet verdict register into the shared pool account: 1,638,140 cells, 249,385 registers, 2,452,246 um2, 3,183 macros, ideal-clock worst slack -9.1 ns and total -41,050 ns before buffering, 5 min 56 s on 4 threads beside other work | `make synth` |
| The same, MPLS-only build | no negative slack | met with 23 ps to spare in the layout estimate, latest path from the buffer manager's phase register into its registered `group_free`: 1,527,544 cells, 233,868 registers, 2,290,640 um2, 2,543 macros, ideal-clock worst slack -9.5 ns and total -42,541 ns before buffering, 5 min 20 s on 3 threads beside other work | `make synth BUILD=gt_tcqf_mpls` |
| The queue manager alone, full size | at most about 50,000 flops, synthesis within 20 minutes, no negative slack | 72,412 registers (missed, accepted), synthesis in 104 s on 2 threads (met), missed 400 MHz by 14 ps in the layout estimate, after six attempts over three rounds of work (-586, -277, -174, -118, -52 and -35 ps before the registered reset). 693,413 cells, 242,401 um2, 637 macros. Inside both full builds its paths meet the clock, and the synthesis of its layout build within `make pnr` meets it by 8 ps | `make synth TOP=gt_queue_manager`, `make synth TOP=gt_queue_manager EXTRA_DEFINES=-DGT_LAYOUT_BUILD` |
| CI on two cores | within 45 minutes | 38 min 19 s on an earlier tree, from a clean clone with an empty HOME, held to two cores with taskset while the other cores were idle (2,299 s, 76 CPU-minutes). This tree's `.ci/run` passed from a clean clone with an empty HOME in 54 min 53 s (3,293 s, 110 CPU-minutes), held to two cores that the layouts and synthesis runs beside it also used, so it does not measure the two-core time: 161 passed in the simulator, 34 tests under coverage (98.4 % of lines, 97.1 % of branches), 49 of 49 proofs, 62 mutants caught and 1 waived. Its streams used 4,070 s (simulation), 1,158 s (coverage), 1,180 s (proofs and mutants) and 165 s (checks) of processor time, against 2,599, 882, 976 and 132 s in the idle run, and only one mutant (3 s) was added between the two | `.ci/run` |

The layout build (`GT_LAYOUT_BUILD`, a 256 KiB buffer and 512 flows) synthesizes to about 1.6 million cells, far past 40,000, so `make pnr` lays it out unit by unit from the same `syn/config.mk` and `syn/gt_tcqf.sdc`, with no setting given on the command line. Each unit of `syn/units.list` is synthesized with `GT_LAYOUT_BUILD` defined and taken through the stock flow as a top of its own, and a unit used once per pipe or port is laid out once. The logic of `gt_tcqf_top` between its units (the register that opens the pipes, the ingress gating and the end of initialization) is the unit `gt_ingress_gate`, so every module that the top instantiates is laid out, and the unit table fails if one is missing from the list. Every port but the clock has its own minimum and maximum delay, 5 % and 40 % of the period, against a virtual clock whose source latency (200 ps) stands for the clock tree insertion delay at the registers that drive and capture these ports in the chip. A unit laid out alone has several thousand ports, so the floorplan sizes each die for its pins as well as its cells. The routed netlist is proved equal to the RTL in two steps, RTL against the synthesized netlist and that against the routed one, and only a pass of both counts. After the units, `make pnr` runs `make gatesim` on the synthesized layout build. The checks are listed on the verification page (Unit layouts). Ten of the twelve units pass every check, so `make pnr` fails.

| Unit | Cells | Macros | Routed, DRC | Setup slack, slow corner | Hold slack, fast corner | Clock tree, slow corner | Routed netlist against RTL | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `gt_ingress_gate` | 54 | 0 | yes, 0 | +281.6 ps | +53.0 ps | 177 to 184 ps | equivalent | passed |
| `gt_cycle_timer` | 11,400 | 0 | yes, 0 | +119.4 ps | +17.4 ps | 165 to 183 ps | equivalent | passed |
| `gt_parser` | 9,277 | 0 | yes, 0 | +192.3 ps | +16.3 ps | 184 to 208 ps | equivalent | passed |
| `gt_pe_regulator` | 13,944 | 16 | yes, 0 | +282.7 ps | +15.7 ps | 149 to 235 ps | equivalent | passed |
| `gt_mapper` | 17,399 | 44 | yes, 0 | +270.2 ps | +15.3 ps | 169 to 272 ps | equivalent | passed |
| `gt_header_rewriter` | 34,491 | 0 | yes, 0 | +201.7 ps | +16.9 ps | 265 to 299 ps | equivalent | passed |
| `gt_egress_scheduler` | 38,723 | 0 | yes, 0 | +108.8 ps | +7.7 ps | 236 to 268 ps | equivalent | passed |
| `gt_register_block` | 77,448 | 8 | yes, 0 | +112.8 ps | +0.7 ps | 387 to 452 ps | equivalent | passed |
| `gt_statistics` | 110,154 | 112 | yes, 0 | +241.9 ps | +6.2 ps | 277 to 497 ps | equivalent | passed |
| `gt_admission` | 92,809 | 6 | yes, 0 | +106.9 ps | +10.1 ps | 191 to 291 ps | equivalent | passed |
| `gt_queue_manager` | 594,667 after synthesis | 328 | no: global routing stopped with 37 % of the die over capacity | -533.6 ps over 10,474 ends after the clock tree | +2.6 ps after the clock tree | 525 to 911 ps | not run | failed |
| `gt_buffer_manager` | 879,566 | 916 | yes, 0, but 14 slew violations | -177.6 ps | -5.6 ps | 690 to 857 ps | not run, because the flow stops at the failed check | failed |

The ten passing units ran on RTL, settings and constraints equal to this tree's in one run of `make pnr PNR_UNITS="..." PNR_JOBS=2 PNR_CORES=2`, which took 24 minutes. The statistics unit took the longest, 20 minutes. Slacks at the other corners are positive too. The buffer manager row comes from `make pnr TOP=gt_buffer_manager PNR_CORES=3` on this tree, which took 48 minutes and 12.6 GB. A layout of the same RTL with other clock tree settings (50 ps skew bound, wider leaf clusters) missed setup by 198.9 ps and hold by 16.6 ps, and both of its proof steps were equivalent. The queue manager row comes from a run of `make pnr TOP=gt_queue_manager PNR_CORES=3` on RTL and settings equal to this tree's, except for the repair after global routing, which that run never reached. It was stopped in global routing after 37 % of the die came out over capacity in the queue logic, with a peak of 10.0 GB. A second run with the cells spread at a placement density of 0.50 and a balanced clock tree ended global routing with 65 % of the die over capacity, and its settings were not kept.

`make gatesim GATE_CORES=2` passes on this tree, in 780 s beside other work. The layout build's RTL runs the top-level transit test from unknown state (291 checks, 38 frames checked, no unknown output over 16,223 clocks, 15 s). Synthesis of the layout build took 411 s on 2 threads (1,590,585 cells, 257,913 registers, 1,610 macros, layout estimate met by 55 ps). Its netlist, run from unknown state with the kit's cell models, leaves reset with every control output known (1,801 checks) and passes the same transit test against the model (291 checks, 38 frames checked, 333 s). A watch bound into the top fails either run on an unknown control output from the second clock of reset.

## Verification

Unit testbenches check the buffer manager, queue manager, admission, cycle timer, PE regulator and egress scheduler against independent models written from their specification pages. The top-level testbench drives `gt_tcqf_top` through its ports and checks every frame against the C reference model in `dv/model/` over DPI, compares the occupancy registers with the model at quiet points, and decodes the egress pcap captures with tshark to check TC, DSCP, TTL and IPv4 checksums. Register and interrupt tests, the requirement cases (`dv/top/tb_top_cases.svh`), a three-node chain, a short run of the layout build, and egress and common-block benches complete the list. Every test starts the unit under test from a random state and runs with its bound checkers, including the top-level checker of cell conservation and reserve isolation and the buffer checker that tracks the owner of every cell. `make coverage` builds the register testbench (the whole top level), the egress and the cycle timer benches once each under Verilator and runs the tests of `dv/coverage/tests.list`. The lines that only the MPLS-only build compiles are counted as missed, because no MPLS-only top level is built for coverage. The test plan is [doc/verification.rst](doc/verification.rst). The tools that run each step are listed in [tools/README.rst](tools/README.rst).

This is not release 1.0. Both builds meet 400 MHz in the synthesis estimate, but these stand in the way (see Known issues):

- The buffer and queue managers miss their layout checks, and the queue manager alone misses the clock in its own synthesis.
- The DWRR share target beside DetNet holds by the egress page's bound only for shares of at least 3.5 %.
- Several proofs hold only at small sizes or to a bounded depth.

## Known issues

Each line names a failing test, a missed target, a limit or a part not built, with its reason.

- The top-level one-room tests (`top_dwrr_one_room_start`, `top_dwrr_one_room_end` and its layout and MPLS-only forms) count the cut cycles that end on a class holding the turn with credit for its next frame, and fail below `+MIN_EDGES`. From the ports they cannot tell the starts in which the room was within one clock's fall of the frame, where only judging every head against one room decides the order. The egress bench checks that case (`tb_egress_one_room_start`, `_end`, `_detnet` and `tb_egress_exact_fit` with its two settings), but it takes the room from the scheduler's look-ahead register, so a room wrong by the same amount for every head is left to its separate room check.
- A lower quantum written to the active bank while best effort flows can make a deficit wrap to about 262,000 bytes, when the quantum changes between the look-ahead of a send and its deficit write, and the class then keeps the turn for over two cycles. Only best-effort shares suffer, and a swap cannot cause it. No test covers it yet (design review row 62).
- The egress bench's departure judge counts the time to the boundary with a Tc of 10 µs, so in its scenarios at Tc 2 µs (the one-room, port-stop and credit tests) it cannot flag a DetNet frame that should have been dropped at departure. A test in which a departure drop raises the room between two decisions was tried and not added: in this bench the room before such a drop is always below the shortest frame, so no class is passed over just before the rise.
- The reference model takes the margin of one clock of drain as `rate * 5 / 512`, one unit below the egress page's `r_max` when the byte time does not divide 40,000,000 fs, and leaves out the guard's overstatement by its rounded-up rate. The model is then stricter than the page by at most about 75 ps at the slowest byte time, inside its clock of tolerance. Every top-level test runs at 80,000 fs, where both terms are zero.
- The share target of DWRR beside DetNet is met by `top_dwrr_detnet` on this tree (every class within 1.3 %), but the quanta of that test do not guarantee it. With quanta of 1,536 bytes times the class number plus one, one quantum plus one 1,518-byte frame, the rules' own bound on the credit a class holds, is 3.7 % of class 0's share over 50 cycles, so the result depends on where the window ends. The tree before this round's egress change missed with the same test (classes 0, 6 and 7 off by 3.7, 2.5 and 3.4 %). The egress page (DWRR) now bounds each class's error over a window and gives a rule for choosing the quanta, under which every share of at least 3.5 % stays within 2 % over 50 cycles of 10 us beside DetNet at 50 %. No quanta guarantee 2 % to a smaller share with frames up to 1,518 bytes: class 0 of the usual weights (2.8 %) is below that floor, and in `top_dwrr_detnet_quanta` its 2 % holds by measurement only.
- A released early frame whose last beat is checked from 5 to 10 clocks after a PTP step does not yet see that step. A forward step that leaves the frame's cycle shorter than its remaining wire time then lets it end in the next cycle, counted as sent (egress page, PTP steps). Every other released frame already on the wire when a step comes within 7 clocks of a boundary leaves whole, or is aborted with reason PTP step if it no longer fits its cycle (design review row 40, `tb_egress_step_release`, `top_ptp_step_near_fwd`, `_back` and `_long`).
- When the scheduler takes a boundary more than 8 clocks after it falls due, a best-effort frame committed behind the held early frames can end up to 7.5 ns past the guard's limit, which no departure check sees (design review row 51).
- The margin of one clock, the time left at the commit clock and the boundary announcement rest on the node time advancing evenly, within one part in 256 over 13 clocks, frequency corrections included (interface page). Any other change of the node time must come as a PTP step.
- The guard of 47 ns rests on the MAC contract of the interface page: while no frame that it has taken is still being sent, the MAC takes a presented beat within 16 clocks (40 ns) in all per cycle, its fixed latency counted once. A MAC that holds beats longer needs a larger guard by the egress page's formula.
- The queue manager misses 400 MHz in its own synthesis by 14 ps (`make synth TOP=gt_queue_manager`), after six attempts over three rounds of work (-586, -277, -174, -118, -52 and -35 ps). Inside the full and MPLS-only builds its paths meet the clock, and its layout build meets the synthesis gate by 8 ps.
- The queue manager holds 72,412 registers in its own synthesis against the plan's budget of about 50,000 flops. The budget was accepted as missed. The registered count steps, block return and lane flags of the timing work added about 6,000, and the registered writes of the head and write-back RAMs added more.
- `make pnr` fails, because two of the twelve units of the layout build miss. The buffer manager routes with no DRC fault, but misses setup by 177.6 ps at the slow corner and hold by 5.6 ps at the fast corner, and 14 nets break the slew limit (`make pnr TOP=gt_buffer_manager`); its best setup figure, -153.6 ps with hold at -15.4 ps, came from the RTL before its free cell counts were registered. Its clock tree is 15 to 18 buffer stages deep, while its ports are timed against 200 ps, so hold buffers pile up on its inputs and their delay lands on the long path from `store.verdict_queue` into a write lane's slot history (a 64-to-1 multiplexer and a compare with `start_queue`). A skew bound of 50 ps, wider leaf clusters and a die packed to 0.71 mm2 did not bring the tree below about 860 ps, and the smaller die left too few rows for hold repair beside the ports, so none of them was kept. Delay cells for hold, taking `verdict_queue` out of the slot history's multiplexers, and a built upper clock distribution are the next steps. The queue manager does not finish global routing, with 37 % of its die over capacity in the queue logic. After its clock tree (525 to 911 ps) setup misses by 533.6 ps over 10,474 ends: at the count outputs (`queue_bytes`, `queue_cells`, `queue_frames`), where about 590 ps is the tree's depth past the ports' 200 ps, from the fill gather of all lists into the head RAM write registers, and on the head RAM read, whose banks lie across the whole top edge of the die. Outputs taken straight from registers, a pipeline stage in the fill gather and macro placement that groups each port's head RAM banks are the next steps. Both units had two attempts on this tree's RTL.
- Each unit is laid out against the port delays of `syn/gt_tcqf.sdc`, 40 % of the period for the logic outside each port, but the checks let a unit's own logic behind a port take up to 60 %. A path between two units can therefore pass both layouts and still be up to 20 % of the period longer than the clock, and the hold budgets of 5 % on both sides leave a like gap. Paths between units are timed only in `make synth`, before layout, and for setup only.
- The MPLS-only build is not laid out. It changes the parser, the header rewriter, the statistics unit and the register block, which `make pnr` lays out in the default build's form. It is synthesized and timed by `make synth BUILD=gt_tcqf_mpls`.
- The layout checks compare the clocks, uncertainties, latencies and port delays of the final constraints with `syn/gt_tcqf.sdc`, but not the port drive (`set_driving_cell`) or load (`set_load`). The platform sets no fanout limit, so the fanout check cannot fail.
- No test removes the clear of a head RAM word's error flag when the word is written. `qm_ecc` still passes with that line removed, so a second error in a refilled slot that goes unreported would not be caught.
- The 1R1W RAM wrapper leaves out `fakeregfile_128x64`, whose pins routed with spacing faults under the earlier wide halos, so such arrays take twice as many 64x64 macros (the mapper 22 to 44, the buffer manager 288 to 576). With the packed halos a small design of eight of them routed clean, but the wrapper was not switched back, because that would change the macros of units that pass.
- The equivalence proof of a routed unit takes x and undriven bits of the RTL reference as don't care, such as the slices of a shared interface that another unit drives. The splits of the egress scheduler and of admission into parts were checked by their tests, proofs and mutants, and not proved equal to the unsplit units (the cycle timer's split was).
- The queue manager's proof of the whole unit (two ports of two cycle and two best-effort queues, blocks of two descriptors, SECDED replaced by pass-through stand-ins) is bounded at 7 clocks, 6 after the unit's registered reset: a descriptor is sent on its clock 3 and reclaimed on its clock 6, a block is written back and freed, and a detach comes on clock 4, but no merge and no block read back from the block RAM fall inside that bound. The single-queue proofs (order bounded at 13 clocks, heads and counts at 16) reach a block read back. Merges are checked by the bound checker in simulation only.
- Every admission account is proved unbounded for several events a clock, with 17 lemmas that tie each stage to the ledger, at two ports, two classes and an enqueue latency of 9. Every admission proof assumes one-cell free and allocation reports and no admission refusal reason from the mapper. Account moves alone are bounded at 12 clocks.
- Write-lane cell ownership is bounded at 20 clocks, which reaches the first release of the tracked cell but not its reuse. No bank accessed twice in a clock is proved for the whole buffer manager with its lanes as stand-ins, which rest on read-lane proofs with 2 contexts (32 in the unit). The buffer checker asserts cell ownership for every cell in simulation.
- A flush of several full cycle queues is merged out through one slot per port, about eight descriptors every five clocks, so `flush_done` can come thousands of clocks late after a resynchronization with full queues (design review row 28).
- The queue manager reports errors found on the same clock in two of its RAMs as one event, because its error outputs are one bit each.
- The write lanes stop taking beats when a group's free list falls below 152 rows, so the buffer headroom must be at least 4 x 152 cells plus the cells in flight, or a lane can stop while the accounts show room.
- `qm_wb_worst` reaches 56 unsent write-back entries against the derived bound of 66. No unit test flushes during that sequence, and none sweeps a block read across each clock of a write-back write.
- The lost-descriptor, block-overrun and admission pairing errors cannot be reached by traffic or by a memory injection. Injection code 5 raises them to test the reporting path only.
- Stale heads are removed one every two clocks, not one a clock. The egress specification bounds the delay this adds.
- A frame is enqueued 96 clocks (240 ns) after its last beat, to cover the longest wait of a staged short frame. A frame decided with the current cycle (d = 0) near the end of the cycle can reach its queue after the boundary and is then removed as a stale head.
- The idle monitor of `dv/top/tb_top_idle.f`, which splits a cycle's idle time into its causes, is not in the test list and still names the old 13-clock margin.
- `rst_n` must be held low for at least two clocks, because the buffer and queue managers register it and follow one clock later (interface page). On the first clock of simulation their registered reset copies are unknown, so the RAM checker leaves that clock out.
- Synthesis warns of nine reads in the queue manager whose index could pass the end of an array of a size other than a power of two (the write-back ring, the free block buffer, the return registers, a queue's view, the head RAM banks and the fill code). These were not examined this round; the netlist and RTL tests from unknown state pass.
- The top-level DWRR order tests (`top_dwrr_order_109`, `top_dwrr_order_77`, their `_spread` forms and `top_layout_dwrr_order_77_spread`) replay every departure after cut cycles, but they also pass with the transmit model from before the mend of design review row 56, which counted a commit twice for one clock. That fault is caught by the egress bench (`tb_egress_dwrr_room_109` and `_77`), which checks the room on every clock.
- `a_detnet_fits` checks the end-time part of the fit rule, S + W <= R - G, with the allowance term as S. It does not check S < P.
- While a port is stopped, the kept departure limits are lowered by core clocks, not by node time. A frame whose last beat passes its check before a start boundary can still be on the wire after that boundary, within its own cycle. A stop on the decision clock itself is not aimed at by a test.
- The cycle timer bench does not model a backward step that keeps the cycle while that cycle's boundary falls due during the classification, and no test reaches it. A stop while a raised boundary waits for `boundary_ready` is not aimed at by a test either.
- The mapper budget proof (`mapper budget`, free boundary count) is bounded at 11 clocks: at most three frames of the watched entry, 0 to 2 clocks apart, so a counter read back from the RAM and a slot reused by a later target are not reached. Those rest on the read-modify-write pipeline's proof and on the top-level budget tests.
- The mapper takes `IFACE_PIPE`, the interface enable, offsets and budgets one clock after the decision point. The interface page lets a frame decided within an interface table write's four clocks see the old or the new entry, but states no rule for a write of `IFACE_PIPE` while traffic flows.
- The start of a port whose grid boundary falls due before its start boundary is taken (cycle timer page, Starting a port) is stated from the RTL, and no test enables a port that close to a grid boundary.

## Running

The flow runs from the repository root with GNU make. It needs the simulator and the synthesis tool named in tools/README.rst, Verilator, slang, gcc and Python 3. CI runs `.ci/run`, which installs the Debian and Python packages that the tests use and then calls `make ci`.

| Command | What it does |
| --- | --- |
| `make ci` | Runs four streams side by side (`dv/scripts/ci_streams.sh`), each free to use every core: `lint`, `elab` and `gatesim-rtl`, `test` followed by `model-check`, `coverage`, and `formal` followed by `mutants`. Each stream's lines are marked with its name as they come, each stream's processor time is printed at the end, and the run closes with the regression summary. Its `test` step leaves out the tests of `dv/coverage/tests.list`, because `coverage` runs them under Verilator with assertions on and fails on any of them that fails, so that each test runs once. It fails when any stream fails. |
| `make lint` | Lints both builds (`rtl/gt_tcqf.f` and `rtl/gt_tcqf_mpls.f`), and the default build with its bound checkers, with Verilator `-Wall` and slang. Any warning fails unless `rtl/lint/` waives it with a reason. |
| `make elab` | Elaborates both builds for synthesis and refuses latches, combinational loops, multiply driven nets, asynchronous resets and three-state drivers, and undriven nets once the top level is listed. |
| `make test` | Runs every test of `dv/tests.list` in the simulator, with assertions on and a random start state in the unit under test. |
| `make test TESTS="a b"` | Runs the named tests only. |
| `make test SIM=verilator` | Runs the same tests built by Verilator (`--binary --timing --assert`). Logs go to `build/test/verilator/`. |
| `make model-check` | Builds the reference model's own cases and runs them. |
| `make formal` | Runs the SymbiYosys proofs listed in `formal/run_proofs.sh` and fails on any proof that is not passed, an undecided one included. |
| `make coverage` | Builds each testbench of `dv/coverage/tests.list` once under Verilator with line, branch and user coverage, runs those tests, and fails below 90 % of lines or branches of the RTL, on an exclusion without a reason, on a cover point never hit or on a failing test. Add `TESTS="a b"` to run some tests only. |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy of the repository in `build/mutants/` and runs the test that should catch it. A waived row is checked for its line but not run. Add `MUTANTS="m01 m02"` to run some rows only. |
| `make synth` | Synthesizes the full-size default build for ASAP7 at 400 MHz, slow corner, with `syn/gt_tcqf.sdc`. Reports and netlist go to `build/synth/`, and the target fails if a path misses the clock. Add `TOP=<module>` to synthesize one unit, or `BUILD=gt_tcqf_mpls` for the MPLS-only build. |
| `make pnr` | Lays out the layout build (`GT_LAYOUT_BUILD`, a 256 KiB buffer and 512 flows) unit by unit: each unit of `syn/units.list` is synthesized and placed and routed with the stock OpenROAD-flow-scripts, `syn/config.mk` and `syn/gt_tcqf.sdc`, checked and proved equal to its RTL, and the table of every unit is printed. Then it runs `make gatesim`. It fails when any unit misses a check (an open net, a router DRC or antenna violation, a slew or capacitance violation, an untimed endpoint, a constraint other than the stated one, a timing exception, a port without its own minimum and maximum delay, negative setup or hold slack at either corner, or a proof step that is not equivalent), when a unit of the top level is missing from the list, or when a netlist run fails. `PNR_JOBS=2` lays out two units at once. `PNR_UNITS="a b"` lays out the named units only and says what it left out. `TOP=<module>` lays out one unit. Results go to `build/pnr/<unit>`. |
| `make gatesim` | Runs the layout build's RTL from unknown state in the top-level transit test (`make gatesim-rtl`), then synthesizes the layout build and runs its netlist from unknown state: the reset check of `dv/gate/tb_gate_reset.sv` and the same transit test against the model. A watch bound into the top fails the run on any unknown control output after the second clock of reset. `make gatesim-run` repeats the netlist simulations on the last netlist. |
| `make clean` | Removes `build/`. |

Tests run in parallel, one per core unless you set `JOBS`. Each test writes `build/test/<name>.log` and is stopped after `TEST_TIMEOUT` seconds of wall-clock time (900 by default). The runner prints PASS, FAIL or KNOWN-FAIL as each test ends and closes with one line, `N passed, M failed`.

A line of `dv/tests.list` reads `<name> <file list> <top module> <unit under test> <seed> [+plusarg ...]`. The file list may include C models, which both simulators compile, and every test also gets `+seed=<seed>`. A test passes only when the simulator exits 0 and the log holds `TEST PASSED checks=<n>` with n above 0 and no `TEST FAILED` or error line. A test that cannot build or run fails.

A failing test that is known is listed in `dv/known_failures.list` with a reason. It still runs and is reported on its own line, but it does not fail `make test`. Once it passes, `make test` fails until you remove its line.

Mutants are drawn with `dv/scripts/mutants_draw.py --seed S --count N --test TEST [--kind control|data] FILE...`, which picks lines with `shuf` from a seeded source and appends rows to the table. A mutant counts as caught when its test fails, or, for a row whose test is `proof:FOLDER/TASK`, when that proof of `formal/` fails. A build error, a line that no longer matches and a wall-clock timeout are not catches. `make mutants` fails on any survivor without a waiver, and at most two rows may carry one.
