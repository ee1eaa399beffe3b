#!/bin/bash
# Run the formal proofs

set -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
# Each process of a proof may use this much processor time, so that a loaded
# machine slows a proof without failing it; the wall-clock limit is a backstop
limit=${FORMAL_TIMEOUT:-600}
wall=$((limit * 4))
jobs=${FORMAL_JOBS:-$(nproc)}

# Longest first, so that no long proof starts last
proofs=(
  "queue k2_heads" "queue k2_order" "queue qm_flush_reach" "queue qm_flush" "queue qm_queues"
  "queue qm_queues_reach" "admission accounts_class" "admission accounts_lemmas"
  "admission accounts_reserve" "admission accounts_shared" "admission accounts_inflight"
  "buffer write_cells" "admission frames" "secded w52" "scheduler bmc" "admission moves"
  "buffer free_list_s3" "secded w64" "mapper budget" "buffer free_list_s2" "admission traffic_reach"
  "scheduler cover" "fifo ram_d2" "fifo ram_d5" "fifo ram_d4" "admission answers"
  "buffer read_position" "buffer read_cells" "admission accounts_reclaim" "queue k2_reach"
  "fifo flop_d3" "fifo flop_d4" "mapper budget_cover" "rmw_pipe d4_steal0" "rmw_pipe d4_steal2"
  "rmw_pipe d8_steal3" "secded w4" "secded w14" "secded w16"
  "buffer write_cells_cover" "buffer read_cells_cover" "buffer reclaim_cells" "buffer reclaim_cells_cover"
  "buffer bank_access" "buffer bank_access_cover"
  "buffer read_position_l1" "buffer read_position_l2" "buffer read_position_l3" "buffer write_quiet"
)

# Pick some of the proofs, given as "proof task" pairs split by commas
if [ -n "${FORMAL_PROOFS:-}" ]; then
  IFS=',' read -r -a proofs <<< "$FORMAL_PROOFS"
fi

mkdir -p "$out/src"
echo "formal: running ${#proofs[@]} proofs, $jobs at a time, ${limit}s of processor time for each process"

# Spell out $onehot in a copy of the decoder, because the proof front end lacks it
onehot=$(grep -c '\$onehot(' "$root/rtl/common/gt_secded_dec.sv")
sed 's/\$onehot(\([a-z_]*\))/($countones(\1) == 1)/' "$root/rtl/common/gt_secded_dec.sv" \
  > "$out/src/gt_secded_dec.sv"
if [ "$onehot" -ne 1 ] || grep -q '\$onehot' "$out/src/gt_secded_dec.sv"; then
  echo "formal: cannot prepare the decoder copy ($onehot uses of \$onehot)"
  exit 1
fi

# Shrink the descriptor, the block size and the counts for the queue list proof, in copies
python3 "$root/formal/queue/small_desc.py" "$root/rtl/common/gt_pkg.sv" "$out/src/gt_pkg_small_desc.sv" ||
  exit 1
sed -e 's/BLOCK_DESCS = 8;/BLOCK_DESCS = 2;/' \
  -e 's/NUM_BLOCKS = BUF_CELLS \/ BLOCK_DESCS + 288;/NUM_BLOCKS = 16;/' \
  -e 's/COUNT_W = CELL_CNT_W;/COUNT_W = 6;/' -e 's/BYTES_W = $clog2(BUF_CELLS \* CELL_BYTES + 1);/BYTES_W = 6;/' \
  "$root/rtl/queue/gt_qm_pkg.sv" > "$out/src/gt_qm_pkg_k2.sv"
if [ "$(grep -cE 'BLOCK_DESCS = 2;|NUM_BLOCKS = 16;|COUNT_W = 6;|BYTES_W = 6;' "$out/src/gt_qm_pkg_k2.sv")" -ne 4 ]; then
  echo "formal: cannot prepare the small queue manager package"
  exit 1
fi

# Shrink ports, queues, the descriptor and the block size for the queue manager proof, in
# copies, and take the checker without its bind, which names four ports
python3 "$root/formal/queue/small_qm.py" "$out/src/gt_pkg_small_desc.sv" "$out/src/gt_pkg_qm.sv" \
  "$root/rtl/queue/gt_qm_pkg.sv" "$out/src/gt_qm_pkg_qm.sv" || exit 1
sed '/^bind gt_queue_manager gt_queue_manager_checker/,/^);/d' \
  "$root/rtl/checkers/gt_queue_manager_checker.sv" > "$out/src/gt_queue_manager_checker_unbound.sv"
if grep -q '^bind' "$out/src/gt_queue_manager_checker_unbound.sv"; then
  echo "formal: cannot prepare the queue manager checker"
  exit 1
fi

# Shrink ports, classes and the enqueue latency for the admission proof, in a copy
sed -e 's/NUM_PORTS = 4;/NUM_PORTS = 2;/' -e 's/ PORT_W = 2;/ PORT_W = 1;/' \
  -e 's/NUM_BE_CLASSES = 8;/NUM_BE_CLASSES = 2;/' -e 's/BE_CLASS_W = 3;/BE_CLASS_W = 1;/' \
  -e 's/LAT_DECISION = 8;/LAT_DECISION = 4;/' -e 's/PLACE_LIMIT = 81;/PLACE_LIMIT = 2;/' \
  -e 's/LAT_ENQUEUE = 96;/LAT_ENQUEUE = 9;/' "$root/rtl/common/gt_pkg.sv" > "$out/src/gt_pkg_admission.sv"
if [ "$(grep -cE 'NUM_PORTS = 2;| PORT_W = 1;|NUM_BE_CLASSES = 2;|BE_CLASS_W = 1;|LAT_DECISION = 4;|PLACE_LIMIT = 2;|LAT_ENQUEUE = 9;' "$out/src/gt_pkg_admission.sv")" -ne 7 ]; then
  echo "formal: cannot prepare the small admission package"
  exit 1
fi

# Shrink the write-lane staging and the queue count for the write lane cell proof, in a copy
sed -e 's/STAGE_BEATS = 32;/STAGE_BEATS = 8;/' -e 's/STAGE_FRAMES = 32;/STAGE_FRAMES = 4;/' \
  -e 's/QUEUES_PER_PORT = 16;/QUEUES_PER_PORT = 2;/' -e 's/QIDX_W = 4;/QIDX_W = 1;/' \
  "$root/rtl/common/gt_pkg.sv" > "$out/src/gt_pkg_cells.sv"
if [ "$(grep -cE 'STAGE_BEATS = 8;|STAGE_FRAMES = 4;|QUEUES_PER_PORT = 2;|QIDX_W = 1;' "$out/src/gt_pkg_cells.sv")" -ne 4 ]; then
  echo "formal: cannot prepare the small write lane package"
  exit 1
fi

# Run one proof task in its own folder and print its verdict with its wall and processor time
run_one() {
  local proof=$1 task=$2 start status cpu
  start=$(date +%s)
  (cd "$root/formal/$proof" && ulimit -t "$limit" &&
    timeout "$wall" sby -f "$proof.sby" "$task" -d "$out/${proof}_$task" > "$out/${proof}_$task.log" 2>&1
    status=$?
    times > "$out/${proof}_$task.cpu"
    exit $status)
  status=$?
  cpu=$(awk 'END { split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' \
    "$out/${proof}_$task.cpu")
  if [ $status -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$out/${proof}_$task.log"; then
    echo "PASS $proof $task $(($(date +%s) - start))s, ${cpu}s of processor time"
  elif [ $status -eq 124 ]; then
    echo "FAIL $proof $task timed out after ${wall}s of wall-clock time"
  elif [ $status -eq 152 ] || grep -q 'SIGXCPU\|CPU time limit' "$out/${proof}_$task.log"; then
    echo "FAIL $proof $task used up ${limit}s of processor time"
  else
    echo "FAIL $proof $task, see $out/${proof}_$task.log"
  fi
}
export -f run_one
export root out limit wall

# Run the tasks in parallel and fail on any verdict but a pass
start=$(date +%s)
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' | tee "$out/summary.txt"
passed=$(grep -c '^PASS' "$out/summary.txt")
echo "formal: $passed of ${#proofs[@]} proofs passed in $(($(date +%s) - start))s"
[ "$passed" -eq "${#proofs[@]}" ]
