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

- Four ingress pipes at one beat a clock for every frame size from 64 to 9,216 bytes, and one 64-byte frame a clock.
- Parser for up to two VLAN tags, up to four MPLS labels with the cycle in the TC at the interface's label depth, and IPv4 or IPv6 DSCP through each port's DSCP-to-cycle table, with runt, giant, bad `tkeep`, bad class and missing-tag drops.
- Mapper with the cycle offset per (interface, port), the [dmin, dmax] window with late and early drops, interface-to-pipe binding, and per-(interface, port, cycle) byte and cell budgets.
- PE regulator with 1,024 flows a pipe, per-cycle byte and cell contracts in both banks, placement in the earliest cycle with room within the look-ahead, and epoch tags with a scrubber.
- Admission with per-port DetNet reserves, the shared best-effort pool with per-class dynamic thresholds, the charge-then-refund rule for same-clock requests, and a per-group floor that keeps best effort from emptying a cell group.
- Buffer manager with 16 banks on the four-clock window rotation, four write lanes and four read lanes, free lists, reclaim, SECDED on data, links and free-list entries, and error injection.
- Queue manager with 64 queues of descriptor blocks, four enqueues a clock into any mix of queues, a shared write-back buffer, detach at boundaries, demotion merged one descriptor at a time, and reclaim of dropped lists.
- Cycle timer per port with phase, Tc from 2 to 20 us and N from 3 to 8, PTP step handling (stretch, skipped boundaries, resynchronization) and the shadow swap.
- Egress scheduler per port with boundary ordering, the transmit time model including the MAC backlog, the guard and lead time, stale-head removal and DWRR over eight best-effort classes.
- Header rewriter per port with MPLS TC and DSCP marking, demotion marking, the incremental IPv4 checksum, departure checks and aborts.
- AXI4-Lite register block with both table banks, swap control, interrupts, error injection and 64-bit counters. The register map is in [doc/interface.rst](doc/interface.rst) and the C header in [sw/gt_tcqf_regs.h](sw/gt_tcqf_regs.h).
- The MPLS-only transit build (`rtl/gt_tcqf_mpls.f`) leaves out the PE regulator and IP support, and passes lint, elab and its tests.

The specification is in `doc/`: one page per unit, the interface page, the verification plan and the design review table.

## Measured results

Each figure below names the make target that measured it. All simulation figures come from fixed seeds listed in `dv/tests.list`.

| Requirement | Target | Measured | Make target and test |
| --- | --- | --- | --- |
| DetNet at 50 %, best effort at 200 %, frames 64 to 9,216 bytes on four pipes | no admitted DetNet frame lost, last byte before its boundary | 2,786 admitted DetNet frames, none lost, worst margin 4,147 ns before the boundary | `make test`, `top_target_load` |
| Three chained instances, Tc = 4 us, N = 4, link variation 0.45 Tc, 0 % best effort | latency spread at most 2 Tc plus one 9,216-byte serialization (8,739 ns) | 5,304 ns | `make test`, `top_chain_be0` |
| The same at 200 % best effort | 8,739 ns | 5,055 ns | `make test`, `top_chain_be200` |
| Link variation 0.45 Tc, N = 4 | zero late frames | 0 late | `make test`, `top_variation_045` |
| Link variation 0.6 Tc | late count equal to the model's | 14 and 14 | `make test`, `top_variation_060` |
| One interface at twice its budget, one flow at three times its contract | others see zero loss and unchanged cycles | zero loss, every other frame in its chosen cycle | `make test`, `top_isolation_iface`, `top_isolation_flow` |
| DWRR under saturation, frames up to 1,518 bytes | each class within 2 % of its share over 50 cycles | 5 of 8 classes off by 3.0 to 3.9 % of their share (missed) | `make test`, `top_dwrr_share` |
| Best effort fills the time DetNet leaves free | at least 95 % | 96.9 % of the wire busy | `make test`, `top_dwrr_share` |
| Line and branch coverage of the RTL | 90 % | 96.6 % of lines and 95.5 % of branches on a run of an earlier tree in which six tests could not run, so not a pass (not in CI) | `make coverage` |
| Mutants | every one caught, at most two waived | 31 mutants, 29 caught by their tests, 2 waived (one equivalent, one unreachable) | `make mutants` |
| Formal proofs | proofs pass | 13 proofs pass (FIFO and RMW pipeline unbounded, SECDED complete) | `make formal` |
| Timing at 400 MHz, ASAP7 slow corner | no negative slack | missed by 57 ps by the layout estimate, latest path the step classification add in the cycle timer (missed) | `make synth` |

`make pnr` was not run on the layout build of the whole design. The flow has been run on small units only.

## Verification

Unit testbenches check the buffer manager, queue manager, admission, cycle timer and PE regulator against independent models written from their specification pages. The top-level testbench drives `gt_tcqf_top` through its ports and checks every frame against the C reference model in `dv/model/` over DPI, and decodes the egress pcap captures with tshark to check TC, DSCP, TTL and IPv4 checksums. Register and interrupt tests, a three-node chain, and egress and common-block benches complete the list. Every test starts the unit under test from a random state and runs with its bound checkers. The test plan is [doc/verification.rst](doc/verification.rst). The tools that run each step are listed in [tools/README.rst](tools/README.rst).

## Known issues

Each line names a failing test, a missed target, a limit or a part not built, with its reason.

- `bm_same_slot` and the one-bank phase of `bm_one_group` fail. A read lane can read one bank three times in 16 clocks, so 64-byte frames of one port that all sit in one bank are read at 0.188 frames a clock against 0.372 at line rate. DetNet at 50 % in 64-byte frames (0.186 a clock) fits the bound, best effort at line rate does not. No write-side placement was found that keeps every slot in use at one frame a clock (design review case 10).
- `top_dwrr_share` fails. Five of eight best-effort classes are 3.0 to 3.9 % off their DWRR share over 50 cycles (up to 4.7 % on earlier runs), against 2 %. A class's deficit is cleared when its queue's `nonempty` drops, which the queue manager lets happen for a few clocks while a block is read back.
- `make synth` misses 400 MHz by 57 ps in the layout estimate, on the 50-bit step classification sum of the cycle timer, after one fix of the derivation-time add (96 ps before). The scheduler's decision runs from the queue manager's head registers to its dequeue register in one clock, and the queue manager's block-memory read path misses by 141 ps when the unit is synthesized alone.
- `make pnr` was not run on the layout build of the whole design, so routing, hold at the fast corner, the equivalence proof of the routed netlist and the gate-level run from X are not done.
- `make coverage` is not in CI, because a clean run spends about 20 minutes building the Verilator testbenches. It has not been run on the final tree. The register block and statistics units are below 90 % on their own.
- Per-flow over-contract counters are not built. Over-contract drops are counted per port.
- No register shows cell occupancy, so cell conservation is checked in the buffer manager and admission benches, not at the top.
- `make formal` does not prove the free lists or the bank rotation. Simulation assertions cover them.
- No top-level test sends an interface on a pipe it is not bound to. The mapper's drop for it is tested only by the budget tests around it.
- No test drives the queue manager's worst write-back sequence (76 blocks). `qm_adversary` reaches 14.
- Stale heads are removed one every two clocks, not one a clock. The egress specification bounds the delay this adds.
- A one-beat DetNet frame already offered to a MAC that then stops taking beats can still leave after its boundary, because AXI4-Stream cannot withdraw a beat.
- Budgets charge a frame's worst-case cell count, so a budget can refuse a frame that would have fitted by one cell.
- The regulator's hold gates the pipe's `tvalid`. A hold right after a write-lane stall would fire the parser checker's stream rule although no beat is lost. No test reaches it.
- At byte times where the scheduler's per-clock drain is not exact, its busy time drifts long during a busy stretch. Every test uses 100 Gb/s, where it is exact.
- Verilator builds of the largest testbenches take 10 to 15 minutes each.

## Running

The flow runs from the repository root with GNU make. It needs the simulator and the synthesis tool named in tools/README.rst, Verilator, slang, gcc and Python 3. CI runs `.ci/run`, which installs the Debian and Python packages that the tests use and then calls `make ci`.

| Command | What it does |
| --- | --- |
| `make ci` | Runs `lint`, `elab`, `test`, `model-check`, `formal` and `mutants` in that order and ends with the regression summary. |
| `make lint` | Lints both builds (`rtl/gt_tcqf.f` and `rtl/gt_tcqf_mpls.f`), and the default build with its bound checkers, with Verilator `-Wall` and slang. Any warning fails unless `rtl/lint/` waives it with a reason. |
| `make elab` | Elaborates both builds for synthesis and refuses latches, combinational loops, multiply driven nets, asynchronous resets and three-state drivers, and undriven nets once the top level is listed. |
| `make test` | Runs every test of `dv/tests.list` in the simulator, with assertions on and a random start state in the unit under test. |
| `make test TESTS="a b"` | Runs the named tests only. |
| `make test SIM=verilator` | Runs the same tests built by Verilator (`--binary --timing --assert`). Logs go to `build/test/verilator/`. |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy of the repository in `build/mutants/` and runs the test that should catch it. Add `MUTANTS="m01 m02"` to run some rows only. |
| `make synth` | Synthesizes the full-size default build for ASAP7 at 400 MHz, slow corner, with `syn/gt_tcqf.sdc`. Reports and netlist go to `build/synth/`, and the target fails if a path misses the clock. Add `TOP=<module>` to synthesize one unit. |
| `make pnr` | Synthesizes the reduced layout build (`GT_LAYOUT_BUILD`, a 256 KiB buffer and 512 flows) and places and routes it with the stock OpenROAD-flow-scripts and `syn/config.mk`. It fails on an open net, a router DRC violation or a negative setup or hold slack at either corner, and then proves the routed netlist equal to the RTL. Add `TOP=<module>` to lay out one unit. Results go to `build/pnr/`. |
| `make clean` | Removes `build/`. |

Tests run in parallel, one per core unless you set `JOBS`. Each test writes `build/test/<name>.log` and is stopped after `TEST_TIMEOUT` seconds of wall-clock time (900 by default). The runner prints PASS, FAIL or KNOWN-FAIL as each test ends and closes with one line, `N passed, M failed`.

A line of `dv/tests.list` reads `<name> <file list> <top module> <unit under test> <seed> [+plusarg ...]`. The file list may include C models, which both simulators compile, and every test also gets `+seed=<seed>`. A test passes only when the simulator exits 0 and the log holds `TEST PASSED checks=<n>` with n above 0 and no `TEST FAILED` or error line. A test that cannot build or run fails.

A failing test that is known is listed in `dv/known_failures.list` with a reason. It still runs and is reported on its own line, but it does not fail `make test`. Once it passes, `make test` fails until you remove its line.

Mutants are drawn with `dv/scripts/mutants_draw.py --seed S --count N --test TEST [--kind control|data] FILE...`, which picks lines with `shuf` from a seeded source and appends rows to the table. A mutant counts as caught when its test fails. A build error, a line that no longer matches and a wall-clock timeout are not catches. `make mutants` fails on any survivor without a waiver, and at most two rows may carry one.
