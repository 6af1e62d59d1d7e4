#!/usr/bin/env bash
# Build and run the unit and top-level tests, print one line per test and a total
set -u

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"
BUILD=${BUILD:-build}
case $BUILD in /*) ;; *) BUILD=$ROOT/$BUILD ;; esac
BUILD=$BUILD/test
JOBS=${JOBS:-$(nproc)}
# Unit builds running at once; each compiles on -j 2
BUILD_JOBS=${BUILD_JOBS:-$(( (JOBS + 1) / 2 ))}
# A runaway test is stopped by its CPU time, not its wall time, because on a
# machine shared with layouts a test can take seven times its CPU time. The
# longest test takes about 190 s of CPU with the coverage counters. The wall
# clock limit only catches a test that blocks without running.
TEST_CPU_LIMIT=${TEST_CPU_LIMIT:-1200}
TEST_TIMEOUT=${TEST_TIMEOUT:-14400}
TOP_LIST=dv/tests/cases/top_tests.txt
KNOWN=dv/tests/cases/known_issues.txt
TIMES=dv/tests/cases/test_times.txt

# Every build carries the line, branch and cover-point counters, so one run
# gives both the test results and the data of make coverage
VFLAGS=(--cc --exe --main --timing --assert --timescale 1ns/1ps -Wno-fatal
        --x-assign unique --x-initial unique --coverage-line --coverage-user)

# Digest of what a run depends on. make coverage reruns the tests when the
# digest stored with the data is not that of the tree.
sources_digest() {
  {
    verilator --version
    echo "${VFLAGS[*]}"
    find rtl dv -type f ! -path 'dv/mutants/*' ! -path 'dv/coverage/*' ! -path '*/__pycache__/*' -print0 |
      sort -z | xargs -0 sha256sum
  } | sha256sum | cut -d ' ' -f 1
}

if [ "${1:-}" = --data-current ]; then
  if [ -e "$BUILD/data/sources.sha256" ] && [ "$(cat "$BUILD/data/sources.sha256")" = "$(sources_digest)" ]; then
    exit 0
  fi
  echo "no coverage data of this tree in $BUILD/data"
  exit 1
fi

# Test list: unit tests first, then every line of the top-level list
units=()
for list in dv/unit/*/files.f; do
  [ -e "$list" ] || continue
  units+=("$(basename "$(dirname "$list")")")
done
names=()
binaries=()
programs=()
arguments=()
for unit in "${units[@]}"; do
  names+=("tb_$unit")
  binaries+=("unit_$unit")
  programs+=("$BUILD/unit_$unit/Vtb_$unit")
  arguments+=("+seed=1 +verilator+seed+1 +verilator+rand+reset+2")
done
while read -r name seed extra; do
  case $name in ''|\#*) continue ;; esac
  names+=("$name:$seed")
  binaries+=("top")
  programs+=("$BUILD/top/Vtb_top")
  arguments+=("+test=$name +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 $extra")
done < "$TOP_LIST"

# Known issues, one line per seed: "name:seed | failure text | reason". A
# unit testbench runs on seed 1 only, so it is listed as tb_<unit>:1.
declare -A known_text=()
declare -A known_reason=()
trim() {
  local text=$1
  text=${text#"${text%%[![:space:]]*}"}
  printf '%s' "${text%"${text##*[![:space:]]}"}"
}
read_known() {
  local number=0 line entry text reason
  [ -e "$KNOWN" ] || return 0
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    case $line in '' | \#*) continue ;; esac
    IFS='|' read -r entry text reason <<< "$line"
    entry=$(trim "$entry")
    text=$(trim "$text")
    reason=$(trim "$reason")
    if [[ ! $entry =~ ^[A-Za-z0-9_]+:[0-9]+$ ]] || [ -z "$text" ] || [ -z "$reason" ]; then
      echo "$KNOWN:$number: expected 'name:seed | failure text | reason'"
      return 1
    fi
    if [ -n "${known_text[$entry]:-}" ]; then
      echo "$KNOWN:$number: $entry is listed twice"
      return 1
    fi
    known_text[$entry]=$text
    known_reason[$entry]=$reason
  done < "$KNOWN"
}

# A listed test is a known failure only when its first failure is a TEST
# FAILED line holding the listed text. Any other failure counts.
report() {
  local passed=0 failed=0 i name key result listed text
  local -A seen=()
  for i in "${!names[@]}"; do
    name=${names[$i]}
    key=${name//[:\/]/_}
    listed=$name
    [[ $listed == *:* ]] || listed=$listed:1
    seen[$listed]=1
    text=${known_text[$listed]:-}
    result=$(cat "$BUILD/results/$key" 2>/dev/null || echo "FAIL no result")
    if [ "$result" = PASS ]; then
      passed=$((passed + 1))
      echo "PASS       $name"
      [ -n "$text" ] && echo "NOTE!!     $name now passes but is listed in $KNOWN (${known_reason[$listed]}): take it off the list"
    elif [ -n "$text" ] && [[ $result == "FAIL TEST FAILED"* && $result == *"$text"* ]]; then
      echo "KNOWN-FAIL $name: ${result#FAIL } (known issue: ${known_reason[$listed]})"
    else
      failed=$((failed + 1))
      echo "FAIL       $name: ${result#FAIL }"
      [ -n "$text" ] && echo "           $name is listed in $KNOWN only for a failure with '$text'"
    fi
  done
  for listed in "${!known_text[@]}"; do
    [ -n "${seen[$listed]:-}" ] || echo "NOTE!!     $listed is listed in $KNOWN but is not in this run"
  done
  echo "tests done after ${SECONDS}s"
  echo "$passed passed, $failed failed"
  [ $failed -eq 0 ]
}

read_known || exit 1
if [ "${1:-}" = --report ]; then
  report
  exit
fi

mkdir -p "$BUILD/logs" "$BUILD/results" "$BUILD/data"
rm -f "$BUILD"/results/* "$BUILD"/data/* "$BUILD/logs/run_times.txt"
digest=$(sources_digest)

# Build: one binary per unit testbench, one for the top level. Verilator
# exits before the C++ compile rather than hold its memory (over 1 GB for
# the top level) for the whole of it.
build() {  # name top filelist jobs extra...
  local name=$1 top=$2 list=$3 jobs=$4 log=$BUILD/logs/build_$1.log
  shift 4
  rm -rf "${BUILD:?}/$name"
  if verilator "${VFLAGS[@]}" -j "$jobs" "$@" --top-module "$top" -f "$list" \
       -Mdir "$BUILD/$name" -o "V$top" > "$log" 2>&1 &&
     MAKEFLAGS= make -C "$BUILD/$name" -f "V$top.mk" -j "$jobs" >> "$log" 2>&1; then
    return 0
  fi
  echo "build of $name failed, see $log"
  grep -m 3 '%Error\|error:' "$log"
  return 1
}

# Each build leaves a marker when it ends and another when it succeeds
build_bg() {  # name top filelist jobs extra...
  local name=$1
  build "$@" && touch "$BUILD/$name.ok"
  touch "$BUILD/$name.done"
}

# Run: result file holds "PASS" or "FAIL <reason>", and the run time is logged
run() {  # name key binary args...
  local name=$1 key=$2 binary=$3 log=$BUILD/logs/$2.log start=$SECONDS status reason
  shift 3
  (ulimit -S -t "$TEST_CPU_LIMIT" && exec timeout "$TEST_TIMEOUT" "$binary" "$@") > "$log" 2>&1
  status=$?
  echo "$name $((SECONDS - start))" >> "$BUILD/logs/run_times.txt"
  if [ $status -eq 0 ] && grep -qx 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    echo PASS > "$BUILD/results/$key"
    return
  fi
  # The reason is the first failure in the log, so that an assertion that
  # fires before the testbench gives up is not hidden behind its message. A
  # limit or a signal goes first, because it is not the test's own verdict.
  reason=$(grep -m 1 -E '^TEST FAILED|%Error|%Fatal' "$log")
  if [ $status -eq 124 ]; then
    reason="time-out after ${TEST_TIMEOUT}s${reason:+, after $reason}"
  elif [ $status -eq 152 ]; then
    reason="CPU limit of ${TEST_CPU_LIMIT}s reached${reason:+, after $reason}"
  elif [ $status -gt 128 ]; then
    reason="killed by signal $((status - 128))${reason:+, after $reason}"
  fi
  [ -z "$reason" ] && reason="exit status $status without TEST PASSED"
  echo "FAIL $reason" > "$BUILD/results/$key"
}

rm -f "$BUILD"/*.ok "$BUILD"/*.done

# The top-level build is on the critical path, so it gets every core. Its
# largest C++ files hold one test process each with every task inlined, and
# gcc compiles those many times faster without optimization.
build_bg top tb_top dv/tb/files.f "$JOBS" -GLLC_SETS=256 --output-groups 0 \
  -CFLAGS -O0 &
top_pid=$!

# Unit builds run beside it at the same priority. At a lower one they were
# starved by the top-level tests and finished last, holding up the run.
(
  for unit in "${units[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$BUILD_JOBS" ]; do wait -n; done
    build_bg "unit_$unit" "tb_$unit" "dv/unit/$unit/files.f" 2 -CFLAGS -O1 &
  done
  wait
) &
units_pid=$!

# Start order: longest first by the committed run times, and a test with no
# recorded time ahead of them all, because it may be the longest
declare -A seconds=()
if [ -e "$TIMES" ]; then
  while read -r name time; do
    case $name in ''|\#*) continue ;; esac
    seconds[$name]=$time
  done < "$TIMES"
else
  echo "no $TIMES, so the tests start in list order"
fi
order=()
while read -r _ i; do
  order+=("$i")
done < <(for i in "${!names[@]}"; do
  echo "${seconds[${names[$i]}]:-999999} $i"
done | sort -s -k1,1nr)

wait $top_pid
echo "top-level build done after ${SECONDS}s"

# Run in parallel, JOBS at a time. A unit test whose build is still running
# is put off until the unit builds are done.
start_test() {  # index
  local i=$1 name key
  name=${names[$i]}
  key=${name//[:\/]/_}
  if [ ! -e "$BUILD/${binaries[$i]}.ok" ]; then
    echo "FAIL build failed" > "$BUILD/results/$key"
    return
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
  # shellcheck disable=SC2086
  run "$name" "$key" "${programs[$i]}" ${arguments[$i]} "+verilator+coverage+file+$BUILD/data/$key.dat" &
}
put_off=()
for i in "${order[@]}"; do
  if [ -e "$BUILD/${binaries[$i]}.done" ]; then
    start_test "$i"
  else
    put_off+=("$i")
  fi
done
wait $units_pid
echo "unit builds done after ${SECONDS}s"
for i in "${put_off[@]}"; do
  start_test "$i"
done
wait

# The data now belong to the tree as it was when the run started
echo "$digest" > "$BUILD/data/sources.sha256"

report
