#!/usr/bin/env bash
# Mutant runner
#   SIM=... SIM_HOOK=... mutants_run.sh TABLE [ID ...]
# A row's test is a test of dv/tests.list, or proof:FOLDER/TASK for a task of formal/
set -u
table=$1
shift
root=$(pwd)
out=$root/build/mutants
jobs=${JOBS:-$(nproc)}
timeout=${MUTANT_TIMEOUT:-900}
: "${SIM:?set SIM}" "${SIM_HOOK:?set SIM_HOOK}"
# A mutant's test may stop at its first error, since only failing counts
export SIM_STOP_AT_ERROR=1
export root out timeout SIM SIM_HOOK

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=${8:-}
  local copy=$out/$id start=$SECONDS result
  rm -rf "$copy" && mkdir -p "$copy"

  # Copy everything but build products
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | tar -C "$copy" -xf -

  # Check the line still reads as drawn, then change it
  local current
  current=$(sed -n "${line}p" "$copy/$file" 2>/dev/null | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    result="LINE-GONE"
  elif grep -q "^$test[[:space:]]" "$root/dv/known_failures.list"; then
    result="KNOWN-FAIL"
  elif [ -n "$waiver" ]; then
    # A waived row survives by its reason, so only its line is checked
    result="WAIVED"
  else
    MUTANT_NEW=$new awk -v n="$line" 'NR == n { match($0, /^[[:space:]]*/);
      $0 = substr($0, 1, RLENGTH) ENVIRON["MUTANT_NEW"] } { print }' \
      "$root/$file" > "$copy/$file"
    if [[ $test == proof:* ]]; then
      # Only a counterexample catches the mutant; an error or a time-out leaves it not run
      local proof=${test#proof:}
      (cd "$copy" && FORMAL_OUT="$copy/build/formal" FORMAL_JOBS=1 FORMAL_TIMEOUT="$timeout" \
        FORMAL_PROOFS="${proof%/*} ${proof#*/}" bash formal/run_proofs.sh > mutant.log 2>&1)
      if grep -q '^PASS' "$copy/build/formal/summary.txt" 2>/dev/null; then
        result="SURVIVED"
      elif grep -q 'DONE (FAIL, rc=2)' "$copy/build/formal/${proof%/*}_${proof#*/}.log" 2>/dev/null; then
        result="KILLED"
      else
        result="NOT-RUN"
      fi
    else
      (cd "$copy" && python3 dv/scripts/run_tests.py --hook "$SIM_HOOK" --sim "$SIM" \
        --out build/test --jobs 1 --timeout "$timeout" "$test" > mutant.log 2>&1)
      case $(cut -f 2 "$copy/build/test/results.tsv" 2>/dev/null) in
        FAIL) result="KILLED" ;;
        PASS) result="SURVIVED" ;;
        NOBUILD) result="NO-BUILD" ;;
        TIMEOUT) result="TIMEOUT" ;;
        *) result="NOT-RUN" ;;
      esac
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$((SECONDS - start))" > "$copy.result"
  printf '%-4s %-9s %4d s  %s:%s %s\n' "$id" "$result" "$((SECONDS - start))" "$file" "$line" "$test"
}
export -f run_row

# Read the rows, skipping comments and the header
rows=$(grep -v -e '^#' -e '^id	' -e '^[[:space:]]*$' "$table" || true)
if [ $# -gt 0 ]; then
  rows=$(echo "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
fi

# Start the rows whose test runs the whole top first, because they take longest
top_tests=" $(awk '!/^#/ && $2 ~ /^dv\/(top|regs)\// {print $1}' "$root/dv/tests.list" | tr '\n' ' ') "
rows=$(printf '%s\n' "$rows" | awk -F'\t' -v t="$top_tests" 'index(t, " " $6 " ")'
  printf '%s\n' "$rows" | awk -F'\t' -v t="$top_tests" '!index(t, " " $6 " ")')
count=$(printf '%s' "$rows" | grep -c . || true)
echo "Running $count mutants on $SIM, $jobs at a time"
[ "$count" -eq 0 ] && { echo "0 mutants in $table"; exit 0; }
mkdir -p "$out"
rm -f "$out"/*.result

# Run the rows in parallel
printf '%s\n' "$rows" | tr '\t' '\037' | \
  xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<< "$1"; run_row "${f[@]:0:8}"' _ {}

# Judge every row
status=0
waivers=$(printf '%s\n' "$rows" | awk -F'\t' '$8 != ""' | wc -l)
killed=0 survived=0 waived=0 bad=0
while IFS=$'\t' read -r id file line old new test kind waiver; do
  result=$(cut -f 2 "$out/$id.result" 2>/dev/null || echo NOT-RUN)
  case $result in
    KILLED) killed=$((killed + 1)) ;;
    WAIVED)
      if [ -n "$waiver" ]; then
        waived=$((waived + 1))
        echo "$id not run, waived: $waiver"
      else
        bad=$((bad + 1))
        echo "ERROR $id was not run"
        status=1
      fi ;;
    SURVIVED | TIMEOUT)
      if [ -n "$waiver" ]; then
        waived=$((waived + 1))
        echo "$id $result, waived: $waiver"
      else
        survived=$((survived + 1))
        echo "ERROR $id $result: $file:$line is not caught by $test"
        status=1
      fi ;;
    NO-BUILD | LINE-GONE)
      bad=$((bad + 1))
      echo "ERROR $id $result: remove the row from $table"
      status=1 ;;
    KNOWN-FAIL)
      bad=$((bad + 1))
      echo "ERROR $id cannot be judged: $test is a known failure"
      status=1 ;;
    *)
      bad=$((bad + 1))
      echo "ERROR $id did not run"
      status=1 ;;
  esac
done <<< "$rows"
if [ "$waivers" -gt 2 ]; then
  echo "ERROR $waivers waivers in $table, at most two are allowed"
  status=1
fi
echo "mutants: $killed killed, $survived survived, $waived waived, $bad not applicable"
exit $status
