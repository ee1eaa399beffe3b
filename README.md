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

- Four ingress pipes, each taking one beat a clock for back-to-back frames of every size from 64 to 9,216 bytes, one 64-byte frame a clock included. Three mixes stay below one beat a clock, as the buffer manager specification states: three-beat frames back to back (0.75), three- and two-beat frames alternating (5/6), and a short frame with a long one filling exactly 16 clocks (16/17).
- Parser for up to two VLAN tags, up to four MPLS labels with the cycle in the TC at the interface's label depth, and IPv4 or IPv6 DSCP through each port's DSCP-to-cycle table, with runt, giant, bad `tkeep`, bad class and missing-tag drops.
- Mapper with the cycle offset per (interface, port), the [dmin, dmax] window with late and early drops, interface-to-pipe binding, and per-(interface, port, cycle) byte and cell budgets charged with the length-only cell count.
- PE regulator with 1,024 flows a pipe, per-cycle byte and cell contracts in both banks, placement in the earliest cycle with room within the look-ahead, and epoch tags with a scrubber.
- Admission with per-port DetNet reserves, the shared best-effort pool with per-class dynamic thresholds, the charge-then-refund rule for same-clock requests, a per-group floor, and an enqueue at a fixed 96 clocks after the last beat with the descriptor completed from the write lane's placement record.
- Buffer manager with 16 banks on the four-clock window rotation, four write lanes and four read lanes, free lists, reclaim, SECDED on data, links and free-list entries, and error injection. Short frames (one to three beats) are staged until their verdict and spread over the banks by a per-(lane, queue) history, so every queue is read at line rate whatever bank its frames arrive for.
- Queue manager with 64 queues kept as chains of 8-descriptor blocks in the block RAM, with only pointers, counts, the tail block being filled and two head descriptors per visible queue in flops. Head blocks are cached in per-port head RAMs, and the write-back buffer keeps its block data in RAM. Every descriptor block is SECDED-coded once when it fills, and the code word is kept and decoded on every read in the write-back, head and block RAMs alike, with error injection into each. Four enqueues a clock go into any mix of queues, four into one queue included. A detach hands over pointers only, a merge re-appends through the target's tail block, and block reads are granted by urgency, so a queue that holds frames never reads as empty under four ports dequeuing every two clocks.
- Cycle timer per port with phase, Tc from 2 to 20 us and N from 3 to 8, PTP step handling (stretch, skipped boundaries, resynchronization) and the shadow swap. Its running times are kept in halves with a registered carry, so no clock holds more than one carry chain of about 32 bits in front of a compare. It publishes the time left as it will stand on the clock a commit takes effect, and announces each normal boundary 5 clocks ahead. It is built from three parts: node time and step measurement, the derivation with its divider, and the time left with the boundaries.
- Egress scheduler per port with boundary ordering, a transmit time model that drains exactly at every accepted byte time and holds the egress latency allowance for a frame only until its first beat reaches the MAC, a margin of one clock on the timer's time left at the commit clock, early commits of the next cycle queue held in the rewriter and released so that their first beat reaches the MAC on the boundary clock, the guard (47 ns recommended, derived in the egress page) and lead time, stale-head removal, and DWRR over eight best-effort classes in which a class passed over for time keeps its deficit and is credited its quantum. The read lanes serve committed frames in commit order ahead of reclaim, within a bound of 49 clocks that the allowance register's minimum (123 ns) covers. It is built from the DWRR search, the boundary ordering and the commit path as parts of their own.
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
| The same at 200 % best effort | 8,739 ns | 4,917 ns | `make test`, `top_chain_be200` |
| Link variation 0.45 Tc, N = 4 | zero late frames | 0 late | `make test`, `top_variation_045` |
| Link variation 0.6 Tc | late count equal to the model's | 14 and 14 | `make test`, `top_variation_060` |
| One interface at twice its budget, one flow at three times its contract | others see zero loss and unchanged cycles | zero loss, every other frame in its chosen cycle | `make test`, `top_isolation_iface`, `top_isolation_flow` |
| DWRR under saturation, frames up to 1,518 bytes | each class within 2 % of its share over 50 cycles | every class within 1.1 % of its share, the wire 98.1 % busy | `make test`, `top_dwrr_share` |
| The same with DetNet at 50 % on the port | each class within 2 % of its share | missed: classes 0, 6 and 7 are 3.7 %, 2.5 % and 3.4 % off their shares (see Known issues) | `make test`, `top_dwrr_detnet` |
| Best effort fills the time DetNet leaves free | at least 95 % at every frame size up to 1,518 bytes | 96.9 % with 1,518-byte frames, 98.0 % with 64, 98.4 % with 128, 98.3 % with 133 and 98.0 % with random sizes from 64 to 1,518 bytes in the one-bank patterns, 98.2 % beside DetNet at 50 % in `top_dwrr_detnet` | `make test`, `top_bank_pattern_1518`, `_64`, `_128`, `_133`, `_mix`, `top_dwrr_detnet` |
| Short frames of one queue for one bank (design review cases 10 to 13) | each queue read at line rate | 600 64-byte frames of one queue read in 613 clocks against 1,612 of wire time; no admitted DetNet frame lost at the top level | `make test`, `bm_adversarial`, `bm_same_slot`, `top_round_robin_64`, `top_bank_pattern_64` |
| Over-contract drops counted per PE flow | each flow's counter equals the model's, every other flow reads 0 | the offending flow counts 118 of 118 in `top_isolation_flow`; counters on every pipe and in the layout build equal the model, and the register test carries a count past 32 bits | `make test`, `top_isolation_flow`, `top_flow_counters`, `top_layout_flow_counters`, `regs_flow_counters` |
| A PE flow at exactly its contract in 256-byte frames (case 14) | no loss at any arrival phase | 320 frames over all 16 phases, none lost | `make test`, `top_contract_phase` |
| Cell conservation | free + queued + in flight = total | asserted every clock by the top-level checker in every top test, and read from the occupancy registers at every quiet point against the model | `make test`, every `top_*` test |
| Line and branch coverage of the RTL, and the test plan's cover points | 90 % of lines and of branches, every cover point hit | 97.8 % of lines (5,008 of 5,122) and 95.6 % of branches (1,473 of 1,540) over 33 tests, with the lines that only the MPLS-only build compiles counted as missed; queue manager 96.2 % and 94.3 %, egress 99.5 % and 96.5 %, timer 97.2 % and 98.1 %, register block 99.8 % and 100 %, with no exclusion but ten constant functions; all 67 cover points hit | `make coverage` (in `make ci`) |
| Mutants | every one caught, at most two waived | 51 rows across every unit, 28 in control logic: 49 caught by their tests, 2 waived (one equivalent, one unreachable), which are checked for their line but not run. Rows m50 to m59 were drawn on the queue manager's SECDED lines. Row m53 left the table with its line, a head RAM read branch shown to be unreachable and removed | `make mutants` (in `make ci`) |
| Formal proofs | proofs pass, bounded ones with their depth | 47 of 47 proofs pass, using 780 s of processor time. Unbounded: FIFO, RMW pipeline, buffer free lists, read position of every read lane, write lane quiet in reset, no bank accessed twice in a clock across the whole buffer manager (lanes as stand-ins), cell ownership of the read lane and of the reclaim walker, every admission account (in flight, reserve, shared, per class, reclaim) and the answers for several events a clock, by k-induction with 17 lemmas. SECDED complete. Bounded: the whole queue manager at two ports at 6 clocks (order, no descriptor lost or duplicated, counts, never hidden; a descriptor sent and reclaimed, a block written back and freed, a detach), one queue's order at 13 clocks and heads and counts at 16 (reach a block read back from the block RAM), write-lane cell ownership at 20 clocks (reaches the first release), admission account moves at 12, scheduler at 24 | `make formal` (in `make ci`) |
| Timing at 400 MHz, ASAP7 slow corner, full default build | no negative slack | met with 54 ps to spare in the layout estimate, latest path in admission (`u_verdict/s2_refund_q` to `u_accounts/class_q`): 1,658,645 cells, 241,639 registers, 2,452,865 um2, 3,183 macros, ideal-clock worst slack -9.2 ns and total -44,432 ns before buffering, 5 min 28 s on 3 threads | `make synth` |
| The same, MPLS-only build | no negative slack | met with 7 ps to spare in the layout estimate, latest path the same admission path: 1,555,540 cells, 226,139 registers, 2,291,421 um2, 2,543 macros, ideal-clock worst slack -9.4 ns and total -46,958 ns before buffering, 5 min 42 s on 3 threads | `make synth BUILD=gt_tcqf_mpls` |
| The queue manager alone, full size | at most about 50,000 flops, synthesis within 20 minutes, no negative slack | 65,608 flops (missed, accepted), synthesis in 98 s on 2 threads in a fresh work tree (met), missed 400 MHz by 52 ps in the layout estimate (34 ps on the port paths), after four attempts over two rounds of work (-586, -277, -174 and -118 ps before the last change). 715,156 cells, 244,423 um2, 637 macros. SECDED on the head and write-back RAMs added 2,132 flops, 40,878 cells and 38 macros. Latest path from the merge lanes of the detach across two module borders into a queue's lane select and the write-back entry | `make synth TOP=gt_queue_manager` |
| CI on two cores | within 45 minutes | 41 min 38 s, from a run that failed at its last step, so not shown by a passing run. `.ci/run` from a clean clone with an empty HOME, held to two cores with taskset (synthesis and a netlist simulation ran on the other six cores in its first 12 minutes), took 41 min 38 s and 80 CPU-minutes (user 4,544 s, system 258 s), and failed only at its last step because nine mutant rows named lines that had moved. After those rows followed their lines, the same `.ci/run` on eight cores passed in 11 min 24 s and 77 CPU-minutes: 122 passed and 1 known failure in the simulator, 293 model cases, 33 tests under coverage, 47 proofs, 49 mutants caught and 2 waived. A passing run on two cores was not made | `.ci/run` |

The layout build (`GT_LAYOUT_BUILD`, a 256 KiB buffer and 512 flows) synthesizes to about 1.6 million cells (1,598,188 in the `make gatesim` run), far past 40,000, so `make pnr-units` lays it out unit by unit from the same `syn/config.mk` and `syn/gt_tcqf.sdc`, with no setting given on the command line. Each unit of `syn/units.list` is synthesized with `GT_LAYOUT_BUILD` defined and taken through the stock flow as a top of its own, and a unit used once per pipe or port is laid out once. Every port but the clock has its own minimum and maximum delay, 5 % and 40 % of the period, against a virtual clock whose source latency (200 ps) stands for the clock tree insertion delay at the registers that drive and capture these ports in the chip. The figure lies between the insertion delays measured at the fast and the slow corner of the unit layouts, and the layout report lists each unit's own. A unit laid out alone has several thousand ports, so the floorplan sizes each die for its pins as well as its cells. The routed netlist is proved equal to the RTL in two steps, RTL against the synthesized netlist and that against the routed one, and only a pass of both counts. The glue of `gt_tcqf_top` (the register that opens the pipes and the ingress gating) is not laid out on its own. Nine of the eleven units pass every check. Each run used four cores.

| Unit | Cells | Macros | Routed, DRC | Setup slack, slow corner | Hold slack, fast corner | Routed netlist against RTL | Result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `gt_cycle_timer` | 10,577 | 0 | yes, 0 | +188.7 ps | +17.6 ps | equivalent | passed |
| `gt_parser` | 9,277 | 0 | yes, 0 | +192.3 ps | +16.3 ps | equivalent | passed |
| `gt_pe_regulator` | 13,889 | 16 | yes, 0 | +282.7 ps | +11.6 ps | equivalent | passed |
| `gt_mapper` | 16,916 | 44 | yes, 0 | +234.0 ps | +16.9 ps | equivalent | passed |
| `gt_header_rewriter` | 33,422 | 0 | yes, 0 | +264.6 ps | +16.6 ps | equivalent | passed |
| `gt_egress_scheduler` | 35,615 | 0 | yes, 0 | +143.1 ps | +9.9 ps | equivalent | passed |
| `gt_register_block` | 76,688 | 8 | yes, 0 | +110.3 ps | +1.3 ps | equivalent | passed |
| `gt_statistics` | 108,671 | 112 | yes, 0 | +291.9 ps | +3.4 ps | equivalent | passed |
| `gt_admission` | 92,409 | 6 | yes, 0 | +117.8 ps | +10.1 ps | equivalent | passed |
| `gt_queue_manager` | 630,864 | 328 | | | | | not laid out: its synthesis misses 400 MHz by 66 ps, so the flow stops before placement |
| `gt_buffer_manager` | 481,888 | 916 | | | | | not finished: the repair after the clock tree ran out of memory at 16.5 GB |

These runs used the RTL of the units as they stand, except that the cycle timer, egress scheduler and header rewriter rows ran before their last change for the release on the boundary clock, and the queue manager row before its registered block return. The buffer manager's die is set mostly by the halos of its 916 macros (a 3.36 mm2 core at 9.3 % utilization), and its clock tree reaches the registers at about 1.46 ns, far past the 200 ps that its ports are timed against.

`make gatesim` synthesized the layout build in about 12 minutes, on the tree before the queue manager's registered block return and the last test and model updates, and ran its netlist from unknown state. The reset check passed: every control output is known after reset (1,801 checks). The top-level transit test against the model failed: after 4,000 clocks the ingress `tready` outputs went unknown and 5 of 32 frames left. The same test on the RTL of that tree passes, and the RTL run from unknown state fails the same way, from a head descriptor slot of `gt_qm_queue` that has no reset and that the egress scheduler reads for an empty best-effort queue (the pending length and tag) before it looks at the queue's nonempty flag. In silicon the value is masked, so this is the pessimism of unknown values in simulation, but it was traced through the netlist only as far as the same X at the same clock. The netlist test was not repeated on the final tree.

## Verification

Unit testbenches check the buffer manager, queue manager, admission, cycle timer, PE regulator and egress scheduler against independent models written from their specification pages. The top-level testbench drives `gt_tcqf_top` through its ports and checks every frame against the C reference model in `dv/model/` over DPI, compares the occupancy registers with the model at quiet points, and decodes the egress pcap captures with tshark to check TC, DSCP, TTL and IPv4 checksums. Register and interrupt tests, the requirement cases (`dv/top/tb_top_cases.svh`), a three-node chain, a short run of the layout build, and egress and common-block benches complete the list. Every test starts the unit under test from a random state and runs with its bound checkers, including the top-level checker of cell conservation and reserve isolation and the buffer checker that tracks the owner of every cell. `make coverage` builds the register testbench (the whole top level), the egress and the cycle timer benches once each under Verilator and runs the tests of `dv/coverage/tests.list`. The lines that only the MPLS-only build compiles are counted as missed, because no MPLS-only top level is built for coverage. The test plan is [doc/verification.rst](doc/verification.rst). The tools that run each step are listed in [tools/README.rst](tools/README.rst).

This is not release 1.0. Both builds meet 400 MHz in the synthesis estimate, but these stand in the way (see Known issues):

- The queue manager and the buffer manager of the layout build are not laid out, and the queue manager alone misses the clock by 52 ps.
- The netlist test from unknown state fails on an unknown head descriptor that the scheduler reads for an empty queue, and was not run on the final tree.
- The DWRR shares beside DetNet miss 2 % with the test's quanta.
- A PTP step just before a boundary aborts released early frames that are already on the wire.
- Several proofs hold only at small sizes or to a bounded depth.

## Known issues

Each line names a failing test, a missed target, a limit or a part not built, with its reason.

- `top_dwrr_detnet` fails its share target. With the guard of 47 ns and early frames released on the boundary clock, classes 0, 6 and 7 get 26,758, 199,218 and 214,755 ppm of the best-effort bytes against shares of 27,777, 194,444 and 222,222. Every decision follows the DWRR rules of the egress page, and over the 50-cycle window every class is credited the same 54 quanta, so each class's error is the change in the credit it holds between the window's two ends (class 7 ends it holding 37.7 KB). With the test's quanta of 1,536 bytes times the class number plus one, one quantum plus one 1,518-byte frame, the rules' own bound on held credit, is 3.7 % of class 0's share over 50 cycles, so no DWRR order can keep class 0 within 2 % wherever the window ends. At a guard of 100 ns the test passed because its window happened to end where little credit was held. Two rule changes were tried and did not meet the target (a passed-over class raised to one quantum instead of credited one, and a deficit cap of one quantum plus one frame). Holding the turn at a class whose head does not fit, instead of crediting it, is the next rule to try; it would change the egress page, the model and the RTL together.
- A PTP step on one of the clocks from 7 before a boundary to 7 after it closes the release of early frames, and a released early frame of 2 to 15 beats already on the wire is aborted at its last beat and counted with reason PTP step (design review row 40). No test steps within 8 clocks of a boundary.
- When the scheduler takes a boundary more than 8 clocks after it falls due, a best-effort frame committed behind the held early frames can end up to 7.5 ns past the guard's limit, which no departure check sees (design review row 51).
- The margin of one clock, the time left at the commit clock and the boundary announcement rest on the node time advancing evenly, within one part in 256 over 13 clocks, frequency corrections included (interface page). Any other change of the node time must come as a PTP step.
- The guard of 47 ns rests on the MAC contract of the interface page: while its wire is idle the MAC takes a presented beat within 16 clocks (40 ns) in all per cycle, its fixed latency counted once. A MAC that holds beats longer needs a larger guard by the egress page's formula.
- The queue manager misses 400 MHz in its own synthesis, after four attempts over two rounds of work (-586, -277, -174 and -118 ps). Alone, with its ports timed against the virtual clock, it misses by 52 ps, on the merge lanes from the detach across two module borders into every queue's lane select. Inside the full and MPLS-only builds its paths meet the clock.
- The queue manager holds about 65,600 flops against the plan's budget of about 50,000. The budget was accepted as missed, and the registered count steps and block return of the timing work added about 6,000.
- The two-core figure of `.ci/run` (41 min 38 s) comes from a run that failed at the mutant step on nine stale rows; the passing run after the fix was made on eight cores. `make ci` runs formal and the mutants on half the jobs even after the other streams have ended, so on two cores one core idles for the last ten minutes of the run.
- The netlist test of `make gatesim` fails from unknown state, and ran only on the tree before the queue manager's registered block return. A head descriptor slot of `gt_qm_queue` has no reset, and the egress scheduler reads the pending best-effort queue's head length and tag before it checks that the queue holds a frame. The value is masked in silicon, but in simulation from unknown state the X reaches the dequeue and the ingress `tready` outputs. Gating that read by the queue's nonempty flag made the RTL run from unknown state pass on a copy; it is not in this tree, and the netlist run was not repeated.
- Of the eleven units of the layout build, nine pass `make pnr-units`. The queue manager stops at the synthesis gate (66 ps short in the layout build), and the buffer manager's layout ran out of memory after its clock tree (see the layout table). Moving the read lanes' context fields into RAM was tried and reverted, because the fields fit below the RAM wrapper's 4,096-bit threshold and stayed flops, so the unit did not shrink.
- The 1R1W RAM wrapper leaves out `fakeregfile_128x64`, whose pins route with spacing faults, so such arrays take twice as many 64x64 macros (the mapper 22 to 44, the buffer manager 288 to 576).
- The equivalence proof of a routed unit takes x and undriven bits of the RTL reference as don't care, such as the slices of a shared interface that another unit drives. The splits of the egress scheduler and of admission into parts were checked by their tests, proofs and mutants, and not proved equal to the unsplit units (the cycle timer's split was).
- The queue manager's proof of the whole unit (two ports of two cycle and two best-effort queues, blocks of two descriptors, SECDED replaced by pass-through stand-ins) is bounded at 6 clocks: a descriptor is sent on clock 3 and reclaimed on clock 6, a block is written back and freed, and a detach comes on clock 4, but no merge and no block read back from the block RAM fall inside that bound. The single-queue proofs (order bounded at 13 clocks, heads and counts at 16) reach a block read back. Merges are checked by the bound checker in simulation only.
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

## Running

The flow runs from the repository root with GNU make. It needs the simulator and the synthesis tool named in tools/README.rst, Verilator, slang, gcc and Python 3. CI runs `.ci/run`, which installs the Debian and Python packages that the tests use and then calls `make ci`.

| Command | What it does |
| --- | --- |
| `make ci` | Runs four streams side by side (`dv/scripts/ci_streams.sh`): `lint` followed by `elab`, `test` followed by `model-check`, `coverage`, and `formal` followed by `mutants`. Each stream's lines are marked with its name as they come, each stream's processor time is printed at the end, and the run closes with the regression summary. Its `test` step leaves out the tests of `dv/coverage/tests.list`, because `coverage` runs them under Verilator with assertions on and fails on any of them that fails, so that each test runs once. It fails when any stream fails. |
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
| `make pnr` | Synthesizes the layout build (`GT_LAYOUT_BUILD`, a 256 KiB buffer and 512 flows) and places and routes it with the stock OpenROAD-flow-scripts and `syn/config.mk`. It fails on an open net, a router DRC violation, a port without its own minimum and maximum delay, or a negative setup or hold slack at either corner, and then proves the routed netlist equal to the RTL. Add `TOP=<module>` to lay out one unit. Results go to `build/pnr/`. |
| `make pnr-units` | Runs `make pnr` for each unit of `syn/units.list` (or those named by `PNR_UNITS`) in `build/pnr-units/` and prints one table of every unit. It fails when any unit misses a check. |
| `make gatesim` | Synthesizes the layout build and runs its netlist in the simulator from unknown state: the reset check of `dv/gate/tb_gate_reset.sv` and one top-level test against the model. `make gatesim-run` repeats the simulations on the last netlist. |
| `make clean` | Removes `build/`. |

Tests run in parallel, one per core unless you set `JOBS`. Each test writes `build/test/<name>.log` and is stopped after `TEST_TIMEOUT` seconds of wall-clock time (900 by default). The runner prints PASS, FAIL or KNOWN-FAIL as each test ends and closes with one line, `N passed, M failed`.

A line of `dv/tests.list` reads `<name> <file list> <top module> <unit under test> <seed> [+plusarg ...]`. The file list may include C models, which both simulators compile, and every test also gets `+seed=<seed>`. A test passes only when the simulator exits 0 and the log holds `TEST PASSED checks=<n>` with n above 0 and no `TEST FAILED` or error line. A test that cannot build or run fails.

A failing test that is known is listed in `dv/known_failures.list` with a reason. It still runs and is reported on its own line, but it does not fail `make test`. Once it passes, `make test` fails until you remove its line.

Mutants are drawn with `dv/scripts/mutants_draw.py --seed S --count N --test TEST [--kind control|data] FILE...`, which picks lines with `shuf` from a seeded source and appends rows to the table. A mutant counts as caught when its test fails. A build error, a line that no longer matches and a wall-clock timeout are not catches. `make mutants` fails on any survivor without a waiver, and at most two rows may carry one.
