#!/usr/bin/env bash
# Run the SymbiYosys proofs one at a time; any result but PASS fails unless it is listed in known_issues.txt
#   formal/run.sh           proofs on the product RTL
#   formal/run.sh faults    each planted fault on a copy, which must FAIL
#   formal/run.sh faults NAME...   only the named faults
set -u

ROOT=$(cd "$(dirname "$0")/.." && pwd)
BUILD=${BUILD:-build}
case $BUILD in /*) ;; *) BUILD=$ROOT/$BUILD ;; esac
OUT=$BUILD/formal
mkdir -p "$OUT"

# proof name, sby file, task, time limit in seconds
PROOFS=(
  "sf_holder sf_holder.sby - 900"
  "trk_line trk_line.sby bmc 1800"
  "trk_line_pdr trk_line.sby pdr 5400"
  "trk_stage trk_stage.sby prove 600"
  "trk_step trk_step.sby - 600"
  "trk_sum trk_sum.sby - 300"
  "trk_flow trk_flow.sby bmc 1800"
  "trk_flow_pdr trk_flow.sby prove 2400"
  "trk_bound trk_bound.sby prove 900"
  "trk_life_bmc trk_life.sby bmc 900"
  "trk_life trk_life.sby ind 900"
  "lb_wait_slice lb_wait.sby slice 600"
  "lb_wait_unit lb_wait.sby unit 600"
)
KNOWN=$ROOT/formal/known_issues.txt

# fault name, proof it must break
FAULTS=(
  "sf_evict_any_core sf_holder"
  "cam_skips_head trk_line"
  "rr_fixed_priority trk_stage"
  "ack_ignored trk_step"
  "cleanup_after_invalidate trk_flow"
  "dat_sent_twice trk_life_bmc"
  "lb_dropped_snoop_writes lb_wait_slice"
)

command -v sby >/dev/null || { echo "formal: sby is not installed"; exit 1; }

# Run one proof from the given tree; prints its status word. sby ends with
# DONE (PASS, FAIL, UNKNOWN, TIMEOUT or ERROR). A run stopped by our own
# time limit prints no DONE line and counts as TIMEOUT.
prove() {  # tree name sby task limit
  local tree=$1 name=$2 sby=$3 task=$4 limit=$5 dir=$OUT/$6 start=$SECONDS code status
  local args=(-f -d "$dir" "$sby")
  [ "$task" != - ] && args+=("$task")
  # sby finds the [files] paths from the directory it is started in
  (cd "$tree/formal" && timeout "$limit" sby "${args[@]}") > "$dir.log" 2>&1
  code=$?
  status=$(awk '/DONE \(/ { sub(/.*DONE \(/, ""); sub(/[,)].*/, ""); print }' "$dir.log" | tail -1)
  [ -z "$status" ] && [ $code -eq 124 ] && status="TIMEOUT"
  [ -z "$status" ] && status="ERROR"
  echo "$status $((SECONDS - start))"
}

# Known issues: "proof | outcomes | reason". A listed proof is excused only
# for the sby outcomes named, and those can only be TIMEOUT and UNKNOWN, so a
# counterexample or an error always fails.
declare -A known_outcomes=()
declare -A known_reason=()
trim() {
  local text=$1
  text=${text#"${text%%[![:space:]]*}"}
  printf '%s' "${text%"${text##*[![:space:]]}"}"
}
read_known() {
  local number=0 line name outcomes reason word
  [ -e "$KNOWN" ] || return 0
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    case $line in '' | \#*) continue ;; esac
    IFS='|' read -r name outcomes reason <<< "$line"
    name=$(trim "$name")
    outcomes=$(trim "$outcomes")
    reason=$(trim "$reason")
    if [[ ! $name =~ ^[A-Za-z0-9_]+$ ]] || [ -z "$outcomes" ] || [ -z "$reason" ]; then
      echo "$KNOWN:$number: expected 'proof | outcomes | reason'"
      return 1
    fi
    for word in $outcomes; do
      case $word in
        TIMEOUT | UNKNOWN) ;;
        *)
          echo "$KNOWN:$number: $word cannot be listed, only TIMEOUT and UNKNOWN"
          return 1
          ;;
      esac
    done
    known_outcomes[$name]=$outcomes
    known_reason[$name]=$reason
  done < "$KNOWN"
}

failed=0
if [ "${1:-}" = faults ]; then
  shift
  for entry in "${FAULTS[@]}"; do
    read -r fault proof <<< "$entry"
    if [ $# -gt 0 ] && [[ " $* " != *" $fault "* ]]; then continue; fi
    tree=$OUT/faults/$fault
    rm -rf "$tree"
    mkdir -p "$tree"
    cp -r "$ROOT/rtl" "$ROOT/formal" "$tree/"
    if ! patch -s -d "$tree" -p1 < "$ROOT/formal/faults/$fault.patch"; then
      echo "formal fault $fault: patch does not apply"
      failed=1
      continue
    fi
    for line in "${PROOFS[@]}"; do
      read -r name sby task limit <<< "$line"
      [ "$name" = "$proof" ] || continue
      read -r status seconds <<< "$(prove "$tree" "$name" "$sby" "$task" "$limit" "faults/$fault/run")"
      if [ "$status" = FAIL ]; then
        echo "formal fault $fault: $name FAIL as expected ($seconds s)"
      else
        echo "formal fault $fault: $name $status, the fault was not caught ($seconds s)"
        failed=1
      fi
    done
  done
  exit $failed
fi

# With FORMAL_KNOWN=skip a listed proof is not started at all, because an
# undecided one only burns its time limit; the skip is printed.
read_known || exit 1
for line in "${PROOFS[@]}"; do
  read -r name sby task limit <<< "$line"
  outcomes=${known_outcomes[$name]:-}
  reason=${known_reason[$name]:-}
  if [ "${FORMAL_KNOWN:-run}" = skip ] && [ -n "$outcomes" ]; then
    echo "formal $name: SKIPPED, listed in $KNOWN for $outcomes: $reason"
    continue
  fi
  read -r status seconds <<< "$(prove "$ROOT" "$name" "$sby" "$task" "$limit" "$name")"
  if [ "$status" = PASS ]; then
    echo "formal $name: PASS ($seconds s)"
    [ -n "$outcomes" ] && echo "formal $name is listed in $KNOWN for $outcomes: take it off the list unless it is listed for its run time"
  elif [[ " $outcomes " == *" $status "* ]]; then
    echo "formal $name: $status ($seconds s), known issue: $reason"
  else
    echo "formal $name: $status ($seconds s)"
    [ -n "$outcomes" ] && echo "formal $name is listed in $KNOWN only for $outcomes"
    failed=1
  fi
done
exit $failed
