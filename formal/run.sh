#!/usr/bin/env bash
# Run the SymbiYosys proofs one at a time; any result but PASS fails
#   formal/run.sh           proofs on the product RTL
#   formal/run.sh faults    each planted fault on a copy, which must FAIL
set -u

ROOT=$(cd "$(dirname "$0")/.." && pwd)
BUILD=${BUILD:-build}
case $BUILD in /*) ;; *) BUILD=$ROOT/$BUILD ;; esac
OUT=$BUILD/formal
mkdir -p "$OUT"

# proof name, sby file, task
PROOFS=(
  "sf_holder sf_holder.sby -"
  "trk_line trk_line.sby prove"
  "trk_bound trk_bound.sby prove"
)

# fault name, proof it must break
FAULTS=(
  "sf_evict_any_core sf_holder"
  "cam_skips_head trk_line"
  "ack_ignored trk_bound"
)

command -v sby >/dev/null || { echo "formal: sby is not installed"; exit 1; }

# Run one proof from the given tree; prints its status word
prove() {  # tree name sby task
  local tree=$1 name=$2 sby=$3 task=$4 dir=$OUT/$5 start=$SECONDS status
  local args=(-f -d "$dir" "$tree/formal/$sby")
  [ "$task" != - ] && args+=("$task")
  timeout "${FORMAL_TIMEOUT:-1200}" sby "${args[@]}" > "$dir.log" 2>&1
  status=$(awk '/DONE \(/ { sub(/.*DONE \(/, ""); sub(/[,)].*/, ""); print }' "$dir.log" | tail -1)
  [ -z "$status" ] && status="ERROR"
  echo "$status $((SECONDS - start))"
}

failed=0
if [ "${1:-}" = faults ]; then
  for entry in "${FAULTS[@]}"; do
    read -r fault proof <<< "$entry"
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
      read -r name sby task <<< "$line"
      [ "$name" = "$proof" ] || continue
      read -r status seconds <<< "$(prove "$tree" "$name" "$sby" "$task" "faults/$fault/run")"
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

for line in "${PROOFS[@]}"; do
  read -r name sby task <<< "$line"
  read -r status seconds <<< "$(prove "$ROOT" "$name" "$sby" "$task" "$name")"
  echo "formal $name: $status ($seconds s)"
  [ "$status" = PASS ] || failed=1
done
exit $failed
