# Goji-TCQF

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
