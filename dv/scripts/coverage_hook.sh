#!/usr/bin/env bash
# Coverage hook of the test runner
#   coverage_hook.sh verilator LOG WORKDIR FILELIST TOP DUT SEED [+plusarg ...]
# Runs one test on the coverage build that coverage.py made for its file list
# and top module (COVERAGE_BUILDS names their folder), and writes the test's
# coverage data to WORKDIR/coverage.dat. Exit code 2 means no build.
set -u
sim=$1 log=$2 work=$3 filelist=$4 top=$5 dut=$6 seed=$7
shift 7
mkdir -p "$work"
rm -f "$work/coverage.dat"
: >"$log"

# Find the build of this file list and top module
if [ "$sim" != verilator ]; then
  echo "TEST FAILED coverage runs on Verilator only, not $sim" >>"$log"
  exit 2
fi
build="${COVERAGE_BUILDS:?}/$(echo "$filelist" | tr '/.' '__')__$top"
binary="$build/obj/V$top"
if [ ! -x "$binary" ]; then
  [ -f "$build/build.log" ] && tail -n 40 "$build/build.log" >>"$log"
  echo "TEST FAILED no coverage build of $top from $filelist (unit $dut)" >>"$log"
  exit 2
fi

# Run with the same seeds and random start state as the regression
vseed=$seed
[ "$seed" = 0 ] && vseed=1
echo "coverage run of $top, seed $seed" >>"$log"
# Keep running past an error, as the regression simulator does, so that a
# known failure still measures the whole test
"$binary" +verilator+seed+"$vseed" +verilator+rand+reset+2 \
  +verilator+error+limit+1000000 +verilator+coverage+file+"$work/coverage.dat" \
  +seed="$seed" "$@" >>"$log" 2>&1
status=$?
[ "$status" -ne 0 ] && status=1

# Treat an error line as a failure even when the exit code is 0
if [ "$status" -eq 0 ] && grep -Eq '^%(Error|Fatal)' "$log"; then
  echo "coverage_hook.sh: the simulator reported an error" >>"$log"
  status=1
fi
exit "$status"
