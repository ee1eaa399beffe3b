#!/usr/bin/env bash
# Side-by-side CI streams
#   ci_streams.sh JOBS
# Runs lint, elaboration and the RTL run from unknown state, the simulation regression, the coverage run and
# the proofs with the mutants as four streams at once, so that no serial step
# leaves a core idle. Each stream's lines are shown as they come, marked with
# the stream's name, and the script fails when any stream fails. The
# processor time of each stream is printed at the end.
set -u
jobs=${1:-$(nproc)}
# The coverage build compiles on up to four jobs, which bounds its memory
cover=$(( jobs < 4 ? jobs : 4 ))
out=build/ci
mkdir -p "$out"
rm -f "$out"/*.status "$out"/*.times
make="make --no-print-directory"
streams=(checks sim coverage proofs)

# Run one stream, marking its lines and keeping its status and processor time
stream() {
  local name=$1
  shift
  (
    status=0
    for step in "$@"; do
      echo "==== $step ===="
      $make $step || status=1
    done
    echo "$status" > "$out/$name.status"
    # The builtin reads the waited children of this subshell, every step included
    times > "$out/$name.times"
  ) 2>&1 | sed -u "s/^/[$name] /"
}

# Processor seconds from the second line of a times report
seconds() {
  awk 'NR == 2 { total = 0; for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%.0f", total }' "$1" 2>/dev/null
}

start=$SECONDS
echo "CI streams: lint, elab and the RTL run from unknown state, test and model-check on $jobs jobs, coverage on $cover,"\
  "formal and mutants on $jobs, side by side"
# Start the streams with the longest serial work first, so that it is never left to the end.
# Every stream may use every core: the streams share them while they overlap, and
# the last one to finish is not held to a part of the machine.
stream proofs "formal FORMAL_JOBS=$jobs" "mutants JOBS=$jobs" &
stream coverage "coverage JOBS=$cover" &
stream sim "test EXCEPT=dv/coverage/tests.list JOBS=$jobs" "model-check" &
stream checks "lint" "elab" "gatesim-rtl" &
wait

# Judge every stream
status=0
total=0
for name in "${streams[@]}"; do
  result=$(cat "$out/$name.status" 2>/dev/null || echo missing)
  cpu=$(seconds "$out/$name.times")
  total=$(( total + ${cpu:-0} ))
  case $result in
    0) echo "stream $name passed, ${cpu:-?} s of processor time" ;;
    1) echo "stream $name FAILED, ${cpu:-?} s of processor time"; status=1 ;;
    *) echo "stream $name did not finish"; status=1 ;;
  esac
done
echo "CI streams took $(( SECONDS - start )) s and $total s of processor time"
exit $status
