#!/usr/bin/env bash
# Release seed sweep: dv/seed_sweep.sh <Vtb_top> <log folder> [test...]
set -u
binary=$(realpath "$1")
logs=$(realpath -m "$2")
shift 2
cd "$(dirname "$0")/.."
FIRST_SEED=${FIRST_SEED:-1}
LAST_SEED=${LAST_SEED:-20}
SWEEP_JOBS=${SWEEP_JOBS:-2}
# A limit on CPU seconds, not wall time, because the sweep runs at the lowest
# priority and can wait for hours on a busy machine
SWEEP_CPU_LIMIT=${SWEEP_CPU_LIMIT:-3600}

# Every test whose stimulus is drawn from its seed
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  tests=(top_random_16core top_random_hot top_reset_under_traffic top_amo_random top_io_random
         top_policy_hits top_learn_halving_random top_random_mix top_hit_bandwidth top_policy_exact
         top_policy_verdict_128 top_reset_points top_flush_traffic top_uc4_partitions_stash
         top_r9_partition_change top_r7_final_flush top_flush_under_traffic top_reclaim_mask_change
         top_maint_share top_uc5_error_injection top_io_cap top_axi_errors top_protocol_errors
         top_ack_backpressure top_mem_b_backpressure top_io_ar_backpressure
         top_snprsp_accept_bound top_policy_hits_shared)
fi
mkdir -p "$logs"

# One run; its line in results.txt reads: test seed PASS|FAIL seconds [first error].
# A run that passed before is not repeated.
sweep_one() {
  local test=$1 seed=$2 extra log start status error
  grep -qx "$test $seed PASS [0-9]*" "$logs/results.txt" 2>/dev/null && return
  extra=$(awk -v name="$test" '$1 == name { $1 = ""; $2 = ""; print; exit }' dv/tests/cases/top_tests.txt)
  log=$logs/${test}_$seed.log
  start=$SECONDS
  # shellcheck disable=SC2086
  (ulimit -t "$SWEEP_CPU_LIMIT" && exec nice -n 19 "$binary" +test="$test" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 $extra) > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -qx 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    echo "$test $seed PASS $((SECONDS - start))" >> "$logs/results.txt"
  else
    error=$(grep -m 1 'TEST FAILED\|%Error\|Assertion failed' "$log")
    echo "$test $seed FAIL $((SECONDS - start)) status $status ${error:-no error line}" >> "$logs/results.txt"
  fi
}
export -f sweep_one
export binary logs SWEEP_CPU_LIMIT

for seed in $(seq "$FIRST_SEED" "$LAST_SEED"); do
  for test in "${tests[@]}"; do
    echo "$test $seed"
  done
done | xargs -P "$SWEEP_JOBS" -L 1 bash -c 'sweep_one "$0" "$1"'
