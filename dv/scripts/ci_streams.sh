#!/usr/bin/env bash
# Side-by-side CI streams
#   ci_streams.sh JOBS
# Runs the simulation regression, the coverage run and the proofs with the
# mutants as three streams at once, so that one long serial step (the
# coverage build of the whole top level) does not leave cores idle. Each
# stream's lines are shown as they come, marked with the stream's name, and
# the script fails when any stream fails.
set -u
jobs=${1:-$(nproc)}
half=$(( jobs / 2 > 0 ? jobs / 2 : 1 ))
# The coverage build compiles on up to four jobs, which bounds its memory
cover=$(( jobs < 4 ? jobs : 4 ))
out=build/ci
mkdir -p "$out"
rm -f "$out"/*.status
make="make --no-print-directory"

# Run one stream, marking its lines and keeping its status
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
  ) 2>&1 | sed -u "s/^/[$name] /"
}

start=$SECONDS
echo "CI streams: test and model-check on $jobs jobs, coverage on $cover,"\
  "formal and mutants on $half, side by side"
stream sim "test EXCEPT=dv/coverage/tests.list JOBS=$jobs" "model-check" &
stream coverage "coverage JOBS=$cover" &
stream proofs "formal FORMAL_JOBS=$half" "mutants JOBS=$half" &
wait

# Judge every stream
status=0
for name in sim coverage proofs; do
  result=$(cat "$out/$name.status" 2>/dev/null || echo missing)
  case $result in
    0) echo "stream $name passed" ;;
    1) echo "stream $name FAILED"; status=1 ;;
    *) echo "stream $name did not finish"; status=1 ;;
  esac
done
echo "CI streams took $(( SECONDS - start )) s"
exit $status
