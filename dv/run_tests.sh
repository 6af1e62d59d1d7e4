#!/usr/bin/env bash
# Build and run the unit and top-level tests, print one line per test and a total
set -u

ROOT=$(cd "$(dirname "$0")/.." && pwd)
cd "$ROOT"
BUILD=${BUILD:-build}
case $BUILD in /*) ;; *) BUILD=$ROOT/$BUILD ;; esac
BUILD=$BUILD/test
JOBS=${JOBS:-$(nproc)}
# Builds running at once; each Verilator build also compiles on -j 2
BUILD_JOBS=${BUILD_JOBS:-$(( (JOBS + 1) / 2 ))}
TEST_TIMEOUT=${TEST_TIMEOUT:-600}
TOP_LIST=dv/tests/cases/top_tests.txt
KNOWN=dv/tests/cases/known_issues.txt
mkdir -p "$BUILD/logs" "$BUILD/results"
rm -f "$BUILD"/results/*

VFLAGS=(--binary --timing --assert --timescale 1ns/1ps -Wno-fatal
        --x-assign unique --x-initial unique -j 2)

# Build: one binary per unit testbench, one for the top level
build() {  # name top filelist extra...
  local name=$1 top=$2 list=$3
  shift 3
  rm -rf "$BUILD/$name"
  if verilator "${VFLAGS[@]}" "$@" --top-module "$top" -f "$list" \
       -Mdir "$BUILD/$name" -o "V$top" > "$BUILD/logs/build_$name.log" 2>&1; then
    return 0
  fi
  echo "build of $name failed, see $BUILD/logs/build_$name.log"
  grep -m 3 '%Error' "$BUILD/logs/build_$name.log"
  return 1
}

# Run: result file holds "PASS" or "FAIL <reason>"
run() {  # key binary args...
  local key=$1 binary=$2 log=$BUILD/logs/$1.log status reason
  shift 2
  timeout "$TEST_TIMEOUT" "$binary" "$@" > "$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -qx 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    echo PASS > "$BUILD/results/$key"
    return
  fi
  reason=$(grep -m 1 '^TEST FAILED' "$log")
  [ -z "$reason" ] && [ $status -eq 124 ] && reason="time-out after ${TEST_TIMEOUT}s"
  [ -z "$reason" ] && reason=$(grep -m 1 '%Error' "$log")
  [ -z "$reason" ] && reason="exit status $status without TEST PASSED"
  echo "FAIL $reason" > "$BUILD/results/$key"
}

# Builds run side by side: the top-level testbench first, because it takes
# longest, then one per unit testbench. Each leaves a marker when it succeeds.
build_bg() {  # name top filelist extra...
  local name=$1
  build "$@" && touch "$BUILD/$name.ok"
}
rm -f "$BUILD"/*.ok
# The L2 models' tasks are inlined into very large C++ functions, which gcc
# compiles many times faster without optimization.
build_bg top tb_top dv/tb/files.f -GLLC_SETS=256 -CFLAGS -O0 -j "$JOBS" &
units=()
for list in dv/unit/*/files.f; do
  [ -e "$list" ] || continue
  unit=$(basename "$(dirname "$list")")
  units+=("$unit")
  while [ "$(jobs -rp | wc -l)" -ge "$BUILD_JOBS" ]; do wait -n; done
  build_bg "unit_$unit" "tb_$unit" "$list" -CFLAGS -O1 &
done
wait
echo "builds done after ${SECONDS}s"

# Test list: unit tests first, then every line of the top-level list
names=()
commands=()
for unit in "${units[@]}"; do
  names+=("tb_$unit")
  if [ -e "$BUILD/unit_$unit.ok" ]; then
    commands+=("$BUILD/unit_$unit/Vtb_$unit +seed=1 +verilator+seed+1 +verilator+rand+reset+2")
  else
    commands+=("")
  fi
done

while read -r name seed extra; do
  case $name in ''|\#*) continue ;; esac
  names+=("$name:$seed")
  if [ -e "$BUILD/top.ok" ]; then
    commands+=("$BUILD/top/Vtb_top +test=$name +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 $extra")
  else
    commands+=("")
  fi
done < "$TOP_LIST"

# Run in parallel, JOBS at a time
for i in "${!names[@]}"; do
  key=${names[$i]//[:\/]/_}
  if [ -z "${commands[$i]}" ]; then
    echo "FAIL build failed" > "$BUILD/results/$key"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
  # shellcheck disable=SC2086
  run "$key" ${commands[$i]} &
done
wait

# Report
passed=0
failed=0
for i in "${!names[@]}"; do
  name=${names[$i]}
  key=${name//[:\/]/_}
  result=$(cat "$BUILD/results/$key" 2>/dev/null || echo "FAIL no result")
  known=$(grep -m 1 "^${name%%:*}[[:space:]]" "$KNOWN" 2>/dev/null | sed -E 's/^[^[:space:]]+[[:space:]]+//')
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS       $name"
    [ -n "$known" ] && echo "NOTE!!     $name now passes but is listed in $KNOWN ($known): take it off the list"
  elif [ -n "$known" ]; then
    echo "KNOWN-FAIL $name: ${result#FAIL } (known issue: $known)"
  else
    failed=$((failed + 1))
    echo "FAIL       $name: ${result#FAIL }"
  fi
done
echo "tests done after ${SECONDS}s"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
