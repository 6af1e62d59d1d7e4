#!/usr/bin/env bash
# Cells, flops, macros, depth and register paths of nb_tag_pipe or nb_trackers beside their parts, into build/syn/remainder/<unit>/
# Usage: syn/remainder.sh nb_tag_pipe|nb_trackers [work folder]

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?unit}
work=${2:-$root/build/syn/remainder}/$unit
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM
mkdir -p "$work"
cd "$root"

# Parts of the unit
# Every instance with a line of its own in syn/units.txt is read as a black
# box, so the cells left are those of the unit's own logic.
parts=$(awk '!/^#/ && NF {print $1}' syn/units.txt | while read -r module; do
  if grep -qE "^[[:space:]]*$module([[:space:]]|$)" "rtl/$unit.sv"; then echo "$module"; fi
done | tr '\n' ' ')
test -n "$parts" || { echo "no parts of $unit in syn/units.txt"; exit 1; }
echo "$unit parts: $parts" | tee "$work/parts.txt"

params=""
if grep -q "parameter int unsigned LLC_SETS" "rtl/$unit.sv"; then
  params="-G LLC_SETS=256"
fi
blackboxes=""
for part in $parts; do blackboxes+=" --blackboxed-module $part"; done

# WC cell libraries of the flow, unpacked for ABC
libs=""
for group in AO INVBUF OA SIMPLE; do
  lib=$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz)
  zcat "$lib" > "$work/${group}_SS.lib"
  libs+=" -liberty $work/${group}_SS.lib"
done
seq_lib=$(ls "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)

# The flow's ABC script, driver, load and excluded cells for ASAP7
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "$work/abc.constr"

# Generic gates, then ASAP7 cells
yosys -q -l "$work/yosys.log" -p "
  read_slang -f rtl/nb_llc.f --top $unit $params --compat=vcs --ignore-assertions $blackboxes;
  setattr -unset init;
  hierarchy -top $unit;
  synth -top $unit -flatten -run begin:fine;
  tee -o $work/memories.txt select -count t:\$mem*;
  opt -fast -full; memory_map; opt -full; techmap; opt -fast;
  write_json $work/gates_before_abc.json;
  abc; opt -fast;
  tee -o $work/generic_stat.txt stat;
  tee -o $work/generic_flops.txt select -count t:\$_*DFF* t:\$_*SR*_ t:\$_DLATCH*;
  design -save generic;
  delete t:nb_* t:fake*;
  tee -o $work/generic_ltp.txt ltp -noff;
  design -load generic;
  dfflibmap -liberty $seq_lib $dont_use;
  opt;
  setundef -zero;
  abc -script $flow_home/scripts/abc_speed.script -D 3000 -constr $work/abc.constr $libs -liberty $seq_lib $dont_use;
  splitnets;
  opt_clean;
  tee -o $work/asap7_stat.txt stat $libs -liberty $seq_lib;
  write_verilog -noattr -noexpr $work/${unit}_asap7.v
"

# Gates before ABC by source line, to tell which blocks the cells come from
python3 - "$work/gates_before_abc.json" "$unit" > "$work/gates_by_line.txt" <<'PY'
import collections, json, re, sys
cells = json.load(open(sys.argv[1]))["modules"][sys.argv[2]]["cells"].values()
count = collections.Counter()
for cell in cells:
    src = cell.get("attributes", {}).get("src", "").split("|")[0]
    match = re.match(r".*/([^/]+\.sv):(\d+)", src)
    line = (match.group(1), int(match.group(2))) if match else ("no source", 0)
    kind = "flop" if "DFF" in cell["type"] else "gate"
    count[(kind,) + line] += 1
for (kind, name, line), total in sorted(count.items()):
    print(f"{kind} {name}:{line} {total}")
PY

# Register paths at WC, with the parts' instances as black boxes. OpenSTA
# reads no parameters on an instance, so they are dropped.
perl -0pi -e 's/ #\(\n(?:    \.[^\n]*\n)+  \) / /g' "$work/${unit}_asap7.v"
macro_libs=""
for macro in $(sed -n 's/^NB_MACROS = //p; s/^ \{12\}\([a-z].*\)/\1/p' syn/config.mk | tr -d '\\'); do
  macro_libs+=" $lib_dir/$macro.lib"
done
NB_WORK=$work NB_UNIT=$unit \
  NB_LIBS="${libs// -liberty / } $seq_lib $macro_libs" \
  sta -no_init -exit syn/remainder_sta.tcl > "$work/sta.txt"
grep -E "^(wns|tns|worst slack)" "$work/sta.txt"
