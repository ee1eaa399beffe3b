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
- Queue manager with 64 queues kept as chains of 8-descriptor blocks in the block RAM, with only pointers, counts, the tail block being filled and two head descriptors per visible queue in flops. Head blocks are cached in per-port head RAMs, and the write-back buffer keeps its block data in RAM. Four enqueues a clock go into any mix of queues, four into one queue included. A detach hands over pointers only, a merge re-appends through the target's tail block, and block reads are granted by urgency, so a queue that holds frames never reads as empty under four ports dequeuing every two clocks.
- Cycle timer per port with phase, Tc from 2 to 20 us and N from 3 to 8, PTP step handling (stretch, skipped boundaries, resynchronization) and the shadow swap. Its running times are kept in halves with a registered carry, so no clock holds more than one carry chain of about 32 bits in front of a compare.
- Egress scheduler per port with boundary ordering, a transmit time model that drains exactly at every accepted byte time and holds the egress latency allowance for a frame only until its first beat reaches the MAC, early commits of the next cycle queue held in the rewriter until the boundary, the guard and lead time, stale-head removal, and DWRR over eight best-effort classes in which a class passed over for time keeps its deficit and is credited its quantum. The read lanes serve committed frames in commit order ahead of reclaim, within a bound of 49 clocks that the allowance register's minimum (123 ns) covers.
- Header rewriter per port with MPLS TC and DSCP marking from the bank active at release, demotion marking, the incremental IPv4 checksum, a departure check of every DetNet frame with the frames ahead that the MAC has not started, aborts, and MAC outputs driven from flops.
- AXI4-Lite register block with both table banks, swap control, interrupts, error injection, 64-bit counters, buffer occupancy registers (free cells per group, reserve, shared, per-class and reclaim cells, cells in flight, descriptor blocks) and error causes with their counters and a health register, and a 64-bit over-contract counter for each of the 1,024 PE flows of every pipe, held in RAM behind an increment pipeline that takes one drop a clock per pipe. The register map is in [doc/interface.rst](doc/interface.rst) and the C header in [sw/gt_tcqf_regs.h](sw/gt_tcqf_regs.h).
- The MPLS-only transit build (`rtl/gt_tcqf_mpls.f`) leaves out the PE regulator and IP support, and passes lint, elab and its tests.

The specification is in `doc/`: one page per unit, the interface page, the verification plan and the design review table.

## Measured results

Each figure below names the make target that measured it. All simulation figures come from fixed seeds listed in `dv/tests.list`.

| Requirement | Target | Measured | Make target and test |
| --- | --- | --- | --- |
| DetNet at 50 %, best effort at 200 %, frames 64 to 9,216 bytes on four pipes | no admitted DetNet frame lost, last byte before its boundary | 2,782 admitted DetNet frames, none lost, worst margin 4,162 ns before the boundary | `make test`, `top_target_load` |
| Three chained instances, Tc = 4 us, N = 4, link variation 0.45 Tc, 0 % best effort | latency spread at most 2 Tc plus one 9,216-byte serialization (8,739 ns) | 4,900 ns | `make test`, `top_chain_be0` |
| The same at 200 % best effort | 8,739 ns | 5,133 ns | `make test`, `top_chain_be200` |
| Link variation 0.45 Tc, N = 4 | zero late frames | 0 late | `make test`, `top_variation_045` |
| Link variation 0.6 Tc | late count equal to the model's | 14 and 14 | `make test`, `top_variation_060` |
| One interface at twice its budget, one flow at three times its contract | others see zero loss and unchanged cycles | zero loss, every other frame in its chosen cycle | `make test`, `top_isolation_iface`, `top_isolation_flow` |
| DWRR under saturation, frames up to 1,518 bytes | each class within 2 % of its share over 50 cycles | every class within 1.1 % of its share (worst class 1, 54,970 ppm against 55,555) | `make test`, `top_dwrr_share` |
| The same with DetNet at 50 % on the port | each class within 2 % of its share | every class within 1.3 % of its share (worst class 7, 219,374 ppm against 222,222) | `make test`, `top_dwrr_detnet` |
| Best effort fills the time DetNet leaves free | at least 95 % at every frame size up to 1,518 bytes | 96.4 % beside DetNet at 50 % (`top_dwrr_detnet`); 96.6 % in the one-bank patterns of 64, 128 and 133 bytes and of random sizes from 64 to 1,518 bytes; 98.1 % of the wire busy with best effort alone (`top_dwrr_share`); 94.5 % with 1,518-byte frames (missed after two attempts, see Known issues) | `make test`, `top_dwrr_detnet`, `top_bank_pattern_64`, `_128`, `_133`, `_mix`, `_1518`, `top_dwrr_share` |
| Short frames of one queue for one bank (design review cases 10 to 13) | each queue read at line rate | 600 64-byte frames of one queue read in 613 clocks against 1,612 of wire time; no admitted DetNet frame lost at the top level | `make test`, `bm_adversarial`, `bm_same_slot`, `top_round_robin_64`, `top_bank_pattern_64` |
| Over-contract drops counted per PE flow | each flow's counter equals the model's, every other flow reads 0 | the offending flow counts 118 of 118 in `top_isolation_flow`, read 2,668 times during the traffic; counters on every pipe and in the layout build equal the model, and the register test carries a count past 32 bits | `make test`, `top_isolation_flow`, `top_flow_counters`, `top_layout_flow_counters`, `regs_flow_counters` |
| A PE flow at exactly its contract in 256-byte frames (case 14) | no loss at any arrival phase | 320 frames over all 16 phases, none lost | `make test`, `top_contract_phase` |
| Cell conservation | free + queued + in flight = total | asserted every clock by the top-level checker in every top test, and read from the occupancy registers at every quiet point against the model | `make test`, every `top_*` test |
| Line and branch coverage of the RTL, and the test plan's cover points | 90 % of lines and of branches, every cover point hit | 97.9 % of lines (4,888 of 4,992) and 95.6 % of branches (1,398 of 1,462) over 33 tests, with the lines that only the MPLS-only build compiles counted as missed; queue manager 96.6 % and 94.1 %, egress 99.4 % and 96.6 %, register block 99.8 % and 100 %, statistics 99.4 % and 98.8 %, with no exclusion but ten constant functions; all 65 cover points hit | `make coverage` (in `make ci`) |
| Mutants | every one caught, at most two waived | 42 rows across every unit, 23 in control logic: 40 caught by their tests, 2 waived (one equivalent, one unreachable), which are checked for their line but not run. Rows whose lines the queue manager rebuild removed left the table, and new rows were drawn on the new files | `make mutants` (in `make ci`) |
| Formal proofs | proofs pass, bounded ones with their depth | 40 of 40 proofs pass, in 1,015 s on four jobs beside the other CI streams. Unbounded: FIFO, RMW pipeline, buffer free lists, read position of every read lane, write lane quiet in reset, no bank accessed twice in a clock across the whole buffer manager (lanes as stand-ins), cell ownership of the read lane and of the reclaim walker, admission in-flight, shared and reclaim accounts and answers for several events a clock, and every admission account for restricted inputs (k-induction at depth 6). SECDED complete. Bounded: write-lane cell ownership at 20 clocks (reaches the first release), admission account moves at 12, queue order at 13 and queue heads and counts at 16 (reach a block read back from the block RAM), scheduler at 24 | `make formal` (in `make ci`) |
| Timing at 400 MHz, ASAP7 slow corner, full default build | no negative slack | not run on the final tree. On the tree with the restructured cycle timer and the earlier queue manager it missed by 11 ps in the layout estimate (41 min on 3 threads), on the egress scheduler's transmit model (port 2, `drain_fraction` to `drain_accum`), with no cycle timer path among the latest: 2,265,771 cells, 348,828 registers, 2,235,098 um2, 1,637 macros, ideal-clock worst slack -6.1 ns and total -12,710 ns before buffering. The rebuilt queue manager alone misses by 277 ps (next row), so the final tree misses by at least that | `make synth` |
| The same, MPLS-only build | no negative slack | met by 2 ps in the layout estimate on the same tree as the row above (23 min on 4 threads), latest path the egress scheduler's `lead_ns` to `conv_part`: 2,143,747 cells, 334,970 registers, 2,148,881 um2, 1,381 macros. Not run with the rebuilt queue manager | `make synth BUILD=gt_tcqf_mpls` |
| The queue manager alone, full size | at most about 50,000 flops, synthesis within 20 minutes, no negative slack | 59,369 flops (missed), synthesis in about 8.5 minutes cold and 3.5 with the build cache (met), missed 400 MHz by 277 ps in the layout estimate after two attempts (586 ps after the first). 722,059 cells, 196,479 um2, 374 macros. Latest path from the dequeue port through the queue pop into the byte count, then the registered merge target fanning out to 72 list comparators | `make synth TOP=gt_queue_manager` |
| CI on two cores | within 45 minutes | missed. `.ci/run` of this tree passed from a clean clone with an empty HOME in 26 min 26 s on eight cores, using 143 CPU-minutes (116 passed and 2 known failures in the simulator, 293 model cases, 33 tests under coverage, 40 proofs, 40 mutants caught and 2 waived), so two cores need at least 72 minutes. The three streams of `make ci` now run side by side and each mutant's test ends at its first error, but the new tests and proofs added more than these saved. No run on an unshared two-core machine was made | `.ci/run` |

The layout build (`GT_LAYOUT_BUILD`, a 256 KiB buffer and 512 flows) synthesizes to about 2.2 million cells, far past 40,000, so `make pnr-units` lays it out unit by unit from the same `syn/config.mk` and `syn/gt_tcqf.sdc`, with no setting given on the command line. Each unit of `syn/units.list` is synthesized with `GT_LAYOUT_BUILD` defined and taken through the stock flow as a top of its own, and a unit used once per pipe or port is laid out once. The SDC gives every port but the clock its own minimum and maximum input or output delay, and the layout report checks this on the final layout. A unit laid out alone has several thousand ports, so the floorplan sizes each die for its pins as well as its cells. The routed netlist is proved equal to the RTL in two steps, RTL against the synthesized netlist and that against the routed one, and only a pass of both counts. The glue of `gt_tcqf_top` (the register that opens the pipes and the ingress gating) is not laid out on its own. Seven of the eleven units pass every check:

| Unit | Cells | Macros | Routed, DRC | Setup slack, slow corner | Hold slack, fast corner | Routed netlist against RTL | Result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `gt_cycle_timer` | 10,367 | 0 | yes, 0 | +191.2 ps | +11.3 ps | equivalent | passed, on the timer before its datapath was split |
| `gt_parser` | 10,647 | 0 | yes, 0 | +195.2 ps | +16.3 ps | equivalent | passed |
| `gt_pe_regulator` | 16,236 | 16 | yes, 0 | +87.2 ps | +12.2 ps | equivalent | passed |
| `gt_mapper` | 19,614 | 44 | yes, 0 | +252.8 ps | +15.3 ps | equivalent | passed |
| `gt_header_rewriter` | 38,020 | 0 | yes, 0 | +68.4 ps | +17.0 ps | equivalent | passed |
| `gt_egress_scheduler` | 39,839 | 0 | yes, 0 | +32.2 ps | +17.5 ps | equivalent | passed |
| `gt_register_block` | 84,592 | 8 | yes, 0 | +177.5 ps | +13.3 ps | equivalent | passed |
| `gt_statistics` | 141,504 | 112 | yes, 0 | +162.5 ps | -0.06 ps | not run | missed after two attempts; before the per-flow counters' last read-path change it passed every check (138,848 cells, +198.9 ps, +13.0 ps, equivalent) |
| `gt_admission` | 104,119 | 6 | yes, 0 | -7.2 ps | -110.0 ps (-235.6 ps at the slow corner) | not run | missed |
| `gt_buffer_manager` | 474,577 | 916 | | | | | not finished: global placement at iteration 60 after 22 minutes |
| `gt_queue_manager` | | | | | | | not run on the rebuilt queue manager |

The mapper's router spacing faults came from the `fakeregfile_128x64` macro, whose supply stripes start 24 nm from its pins. The 1R1W RAM wrapper now builds from the 32x46 and 64x64 register files only, and the project's own macro snap and reroute scripts were taken out of the layout config. The cycle timer, admission and buffer manager rows ran on the RTL before the timer's datapath change and the read lane's discard queue. Each unit run used four cores.

The synthesized netlist of the whole layout build leaves reset with every control output known when started from X and passes the top-level transit test against the model, both by `make gatesim`, on the RTL before the queue manager rebuild and this round's egress, timer and counter changes. It was not repeated on this tree.

## Verification

Unit testbenches check the buffer manager, queue manager, admission, cycle timer, PE regulator and egress scheduler against independent models written from their specification pages. The top-level testbench drives `gt_tcqf_top` through its ports and checks every frame against the C reference model in `dv/model/` over DPI, compares the occupancy registers with the model at quiet points, and decodes the egress pcap captures with tshark to check TC, DSCP, TTL and IPv4 checksums. Register and interrupt tests, the requirement cases (`dv/top/tb_top_cases.svh`), a three-node chain, a short run of the layout build, and egress and common-block benches complete the list. Every test starts the unit under test from a random state and runs with its bound checkers, including the top-level checker of cell conservation and reserve isolation and the buffer checker that tracks the owner of every cell. `make coverage` builds the register testbench (the whole top level), the egress and the cycle timer benches once each under Verilator and runs the tests of `dv/coverage/tests.list`. The lines that only the MPLS-only build compiles are counted as missed, because no MPLS-only top level is built for coverage. The test plan is [doc/verification.rst](doc/verification.rst). The tools that run each step are listed in [tools/README.rst](tools/README.rst).

This is not release 1.0. These stand in the way: 400 MHz is missed on the full build (the rebuilt queue manager alone by 277 ps), four of the eleven units of the layout build are not laid out clean, best effort falls short of 95 % with 1,518-byte frames, the netlist test predates the last RTL changes, the queue manager's head and write-back RAMs have no SECDED, CI takes longer than 45 minutes on two cores, and several proofs hold only at small sizes, for restricted inputs or to a bounded depth (see Known issues).

## Known issues

Each line names a failing test, a missed target, a limit or a part not built, with its reason.

- `top_bank_pattern_1518` fails one target, after two attempts. No DetNet frame is lost and DetNet holds 49.2 % of the port, but best effort fills 94.5 % of the time DetNet leaves free, against 95 %. Of the 279 ns idle in each cycle, the guard takes 100, the 13-clock margin 32, the end of the cycle where the next 1,518-byte head no longer fits about 120 and the restart after the boundary 27, measured with the idle monitor of `dv/top/tb_top_idle.f`. The 64, 128, 133-byte and mixed patterns reach 96.6 %.
- `tb_egress_pace_lead240` fails. With the lead time set to 240 ns, close to the allowance plus a long frame, the scheduler sends best-effort frames up to 47 ns further ahead of their start than the lead time allows by the bench's busy time. At 260, 300 and 1,200 ns it does not. Whether the scheduler or the bench's busy time is wrong in this range is not known.
- Mutant m36 (the commit that makes a frame the owner of the allowance term) is not caught by the pacing tests at the default lead time, in which the owner term never decides a commit, so its row runs `tb_egress_pace_lead260`, which catches it.
- `.ci/run` needs at least 72 minutes on two cores (143 CPU-minutes, 26 min 26 s on eight), against 45. The coverage build of the register testbench took 1,240 s of wall time beside the other streams.
- `make synth` was not run on the final tree. The rebuilt queue manager alone misses 400 MHz by 277 ps in the layout estimate after two attempts, from the dequeue port through the queue pop into the byte count, and from the registered merge target into the lists' lane selects. On the tree before the rebuild the full build missed by 11 ps on the egress scheduler's transmit model and the MPLS-only build met the clock by 2 ps.
- The queue manager holds 59,369 flops against a budget of about 50,000, after two attempts. Its per-queue state (64 queues of about 700 flops) is most of it.
- The queue manager's head RAMs and write-back RAMs hold descriptor blocks without SECDED (design review row 27). A bit flipped there changes a descriptor with no ECC event, and an injection into the block RAM is seen only in a block that is read back from it, not in the four blocks a queue caches.
- A flush of several full cycle queues is merged out through one slot per port, about eight descriptors every five clocks, so `flush_done` can come thousands of clocks late after a resynchronization with full queues (design review row 28).
- Of the eleven units of the layout build, seven pass `make pnr-units`. Statistics misses hold at the fast corner by 0.06 ps after two attempts. Admission misses hold at both corners (-110.0 ps fast, -235.6 ps slow) and setup by 7.2 ps, because its input ports are timed against an ideal clock while the clock tree reaches its registers at about 300 ps and hold repair stops at its buffer limit; timing the ports against the clock that reaches the neighbouring units' registers is a constraint change not yet made. The buffer manager (474,577 cells, 916 macros) did not finish global placement in 22 minutes, because the read lanes' context arrays are built from flops. The rebuilt queue manager was not laid out. The cycle timer was laid out before its datapath change.
- The 1R1W RAM wrapper leaves out `fakeregfile_128x64`, whose pins route with spacing faults, so such arrays take twice as many 64x64 macros (the mapper 22 to 44, the buffer manager 288 to 576).
- The equivalence proof of a routed unit takes x and undriven bits of the RTL reference as don't care, such as the slices of a shared interface that another unit drives.
- The netlist test and the reset check from X (`make gatesim`) ran on the synthesized layout build before the queue manager rebuild and this round's egress, timer and counter changes, and were not repeated on this tree. Only the transit test is sized for the layout build.
- The admission reserve and class accounts are proved only for restricted inputs (one event of each kind a clock, one-cell frames, alpha code 6, unbounded by k-induction at depth 6, and moves alone bounded at 12 clocks). Their proofs with several events a clock were undecided after 8 to 9 minutes of processor time and are not in `make formal`. The in-flight, shared and reclaim accounts are proved for several events a clock. Every admission proof assumes one-cell free and allocation reports and no admission refusal reason from the mapper.
- The queue manager's proofs cover one visible queue with blocks of two descriptors, bounded at 13 clocks (order, no descriptor lost or duplicated) and 16 clocks (counts, and a head whenever the queue holds frames), which reach a block read back from the block RAM. Merges, drop and stale lists, reclaim and the write-back buffer are checked by the bound checker in simulation only. The scheduler proofs are bounded at 24 clocks.
- Write-lane cell ownership is bounded at 20 clocks, which reaches the first release of the tracked cell but not its reuse. No bank accessed twice in a clock is proved for the whole buffer manager with its lanes as stand-ins, which rest on read-lane proofs with 2 contexts (32 in the unit). No proof of cell ownership across the whole unit has been run; the buffer checker asserts it for every cell in simulation.
- A one-beat DetNet frame, or a last beat, that the MAC holds back after it is presented can leave after its boundary, because AXI4-Stream cannot withdraw a beat. The MAC must take a presented beat within the guard. A store-and-forward MAC or a fixed latency before the medium must be added to the guard.
- The egress margin (13 clocks) and the 8-clock hold after a boundary rest on the cycle timer showing node time on its time-left output 4 clocks late and the new time left 2 clocks after a take, and the clock on which ingress sees a new cycle rests on the queue manager answering a detach at t0+3.
- No test catches the loss of the frames-ahead term in the departure check or of the allowance owner in the transmit model: two such mutants, tried by hand, survived `top_mac_stall_last_detnet` and `top_bank_pattern_64`, and are not in the mutant table.
- The per-flow over-contract counters keep a counter RAM and a read mirror per pipe, 64 more macros in the statistics unit of the default build (112 in all). The statistics unit's own synthesis meets 400 MHz by 16 ps (73 ps before), on the interface counter sum.
- The write lanes stop taking beats when a group's free list falls below 152 rows, so the buffer headroom must be at least 4 x 152 cells plus the cells in flight, or a lane can stop while the accounts show room.
- `qm_wb_worst` reaches 56 unsent write-back entries against the derived bound of 66. No unit test flushes during that sequence, and none sweeps a block read across each clock of a write-back write.
- The lost-descriptor, block-overrun and admission pairing errors cannot be reached by traffic or by a memory injection. Injection code 5 raises them to test the reporting path only.
- Stale heads are removed one every two clocks, not one a clock. The egress specification bounds the delay this adds.
- A frame is enqueued 96 clocks (240 ns) after its last beat, to cover the longest wait of a staged short frame. A frame decided with the current cycle (d = 0) near the end of the cycle can reach its queue after the boundary and is then removed as a stale head.

## Running

The flow runs from the repository root with GNU make. It needs the simulator and the synthesis tool named in tools/README.rst, Verilator, slang, gcc and Python 3. CI runs `.ci/run`, which installs the Debian and Python packages that the tests use and then calls `make ci`.

| Command | What it does |
| --- | --- |
| `make ci` | Runs `lint` and `elab`, then three streams side by side (`dv/scripts/ci_streams.sh`): `test` followed by `model-check`, `coverage`, and `formal` followed by `mutants`. Each stream's lines are marked with its name as they come, and the run closes with the regression summary. Its `test` step leaves out the tests of `dv/coverage/tests.list`, because `coverage` runs them under Verilator with assertions on and fails on any of them that fails, so that each test runs once. It fails when any stream fails. |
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
