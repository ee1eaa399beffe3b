#!/usr/bin/env bash
# Simulator hook of the test runner
#   sim.sh poppy|verilator LOG WORKDIR FILELIST TOP DUT SEED [+plusarg ...]
# Exit code 2 means the test did not build, so that a mutant with a build
# error is not counted as caught.
set -u
sim=$1 log=$2 work=$3 filelist=$4 top=$5 dut=$6 seed=$7
shift 7
here=$(cd "$(dirname "$0")" && pwd)
flist="python3 $here/../dv/scripts/flist.py"
mkdir -p "$work"

# Check the file list before compiling
if ! $flist check "$filelist" >"$log" 2>&1; then
  echo "TEST FAILED file list incomplete" >>"$log"
  exit 2
fi

# A unit under test that no file defines would silently start from x
if ! $flist modules "$filelist" | grep -qx "$dut"; then
  echo "TEST FAILED no module $dut in $filelist" >>"$log"
  exit 2
fi

case $sim in
  poppy)
    # Random start state in the unit under test, assertions on. A mutant run
    # only needs to know that the test fails, so it ends at the first error
    stop=()
    [ "${SIM_STOP_AT_ERROR:-0}" = 1 ] && stop=(--stop-after-errors 1)
    poppy sim -f "$filelist" --top "$top" --seed "$seed" \
      --two-state=random:"$seed" --two-state-module "$dut" \
      --threads 1 --build-threads 1 "${stop[@]}" \
      +seed="$seed" "$@" >>"$log" 2>&1
    status=$?
    [ "$status" -ne 0 ] && status=1
    error_lines='^(ERROR|FATAL)[:-]'
    # Report a compile error apart from a failing run
    if [ "$status" -ne 0 ] && grep -Eq '^[^ ]+:[0-9]+: error:' "$log"; then
      status=2
    fi
    ;;
  verilator)
    # Build once per file list and top module, shared by the tests of that
    # build; the lock makes parallel tests wait for one build
    build="$(dirname "$work")/builds/$(echo "$filelist" | tr '/.' '__')__$top"
    mkdir -p "$build"
    exec 9>"$build/lock"
    flock 9
    binary="$build/obj/V$top"
    sources=$($flist sources "$filelist"; $flist models "$filelist")
    if [ ! -x "$binary" ] || [ -n "$(find $sources "$filelist" -newer "$binary" 2>/dev/null)" ]; then
      rm -f "$binary"
      {
        # Build C models apart so that they keep C linkage
        objects=()
        for model in $($flist models "$filelist"); do
          object="$(cd "$build" && pwd)/$(basename "${model%.*}").o"
          gcc -O2 -c "$model" -o "$object" || exit 2
          objects+=("$object")
        done
        $flist split "$filelist" "$build/sources.f"
        verilator --binary --timing --assert -Wno-fatal \
          --x-assign unique --x-initial unique \
          -f "$build/sources.f" "${objects[@]}" --top-module "$top" \
          -Mdir "$build/obj" -j 2
      } >"$build/build.log" 2>&1
    fi
    flock -u 9
    if [ ! -x "$binary" ]; then
      tail -n 40 "$build/build.log" >>"$log"
      echo "TEST FAILED Verilator build of $top failed, log $build/build.log" >>"$log"
      exit 2
    fi
    echo "Verilator build of $top in $build" >>"$log"
    # Seed 0 makes Verilator draw its own seed, so map it to 1
    vseed=$seed
    [ "$seed" = 0 ] && vseed=1
    "$binary" +verilator+seed+"$vseed" +verilator+rand+reset+2 \
      +seed="$seed" "$@" >>"$log" 2>&1
    status=$?
    [ "$status" -ne 0 ] && status=1
    error_lines='^%(Error|Fatal)'
    ;;
  *)
    echo "sim.sh: unknown simulator $sim" >>"$log"
    exit 2
    ;;
esac

# Treat an error line as a failure even when the exit code is 0
if [ "$status" -eq 0 ] && grep -Eq "$error_lines" "$log"; then
  echo "sim.sh: the simulator reported an error" >>"$log"
  status=1
fi
exit "$status"
