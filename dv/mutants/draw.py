#!/usr/bin/env python3
"""Draw mutant lines with shuf and append their rows to table.tsv.

Every candidate line is a statement of one of the files below, in an area
that has no rows yet, to which at least one operator of OPERATORS applies. Candidates are split into control
and data lines, shuf draws half of the rows from each (with a fixed random
source, so a draw can be repeated), and the operator of each row is the
first applicable one in a seeded shuffle of the list. Rows already in the
table are never drawn again, and existing rows are never changed. With
--per-file, each file of those areas gives exactly one row, the files taken
in shuf order and the first half of them giving control lines.

    dv/mutants/draw.py --count 20 --seed 1
    dv/mutants/draw.py --count 10 --seed 2
    dv/mutants/draw.py --count 6 --seed 3 --per-file
"""

import argparse
import os
import random
import re
import subprocess
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")

# Files open to mutation: the area each belongs to and the test that runs
# against it. A unit testbench is named tb_<unit>; a file of an area without
# one names a line of dv/tests/cases/top_tests.txt (test, seed, plusargs).
# The RAM wrappers' synthesis branches are tested over macro models
# (ram_tiles), their simulation models by the plain RAM test.
FILES = {
    "rtl/nb_data_bank.sv": ("data array", "data_array"),
    "rtl/nb_data_array.sv": ("data array", "data_array"),
    "rtl/nb_ecc_pkg.sv": ("data array", "data_array"),
    "rtl/nb_ram_sp.sv": ("ram", "ram"),
    "rtl/nb_ram_sp_staged.sv": ("ram", "ram"),
    "rtl/nb_ram_1r1w.sv": ("ram", "ram"),
    "rtl/nb_line_buf.sv": ("line buffer", "line_buf"),
    "rtl/nb_lb_copy.sv": ("line buffer", "line_buf"),
    "rtl/nb_lb_fill_fifo.sv": ("line buffer", "line_buf"),
    "rtl/nb_mem_port.sv": ("memory port", "mem_port"),
    "rtl/nb_mem_rd.sv": ("memory port", "mem_port"),
    "rtl/nb_mem_wr.sv": ("memory port", "mem_port"),
    "rtl/nb_mem_fifo.sv": ("memory port", "mem_port"),
    "rtl/nb_mem_rr_pick.sv": ("memory port", "mem_port"),
    "rtl/nb_egress.sv": ("egress", "egress"),
    "rtl/nb_trk_alloc.sv": ("trackers", "trackers"),
    "rtl/nb_trk_cam.sv": ("trackers", "trackers"),
    "rtl/nb_trk_complete.sv": ("trackers", "trackers"),
    "rtl/nb_trk_errors.sv": ("trackers", "trackers"),
    "rtl/nb_trk_find_first.sv": ("trackers", "trackers"),
    "rtl/nb_trk_pkg.sv": ("trackers", "trackers"),
    "rtl/nb_trk_prefix_or.sv": ("trackers", "trackers"),
    "rtl/nb_trk_rr_pick.sv": ("trackers", "trackers"),
    "rtl/nb_trk_slot.sv": ("trackers", "trackers"),
    "rtl/nb_trk_table.sv": ("trackers", "trackers"),
    "rtl/nb_trk_req_store.sv": ("trackers", "trackers"),
    "rtl/nb_trackers.sv": ("trackers", "trackers"),
    "rtl/nb_snoop_engine.sv": ("trackers", "trackers"),
    "rtl/nb_tag_pipe.sv": ("tag pipeline", "tag_pipe"),
    "rtl/nb_tag_lookup.sv": ("tag pipeline", "tag_pipe"),
    "rtl/nb_decide.sv": ("tag pipeline", "tag_pipe"),
    "rtl/nb_srrip.sv": ("tag pipeline", "srrip"),
    "rtl/nb_sf_victim.sv": ("tag pipeline", "srrip"),
    "rtl/nb_learn.sv": ("learning", "learn"),
    "rtl/nb_learn_regs.sv": ("learning", "learn_regs"),
    "rtl/nb_part.sv": ("partitions", "part"),
    "rtl/nb_maint.sv": ("partitions and maintenance", "top_maint_smoke 1"),
    "rtl/nb_scrub.sv": ("partitions and maintenance", "top_scrub_smoke 1 +no_final_flush"),
    "rtl/nb_io_port.sv": ("io", "top_io_random 1"),
    "rtl/nb_io_issue.sv": ("io", "top_io_random 1"),
    "rtl/nb_io_rd.sv": ("io", "top_io_random 1"),
    "rtl/nb_io_wr.sv": ("io", "top_io_random 1"),
    "rtl/nb_io_slots.sv": ("io", "top_io_random 1"),
    "rtl/nb_io_err.sv": ("io", "top_io_random 1"),
    "rtl/nb_io_pkg.sv": ("io", "top_io_random 1"),
    "rtl/nb_amo_alu.sv": ("atomics", "top_amo_ops 1"),
    "rtl/nb_amo_modify.sv": ("atomics", "top_amo_ops 1"),
    "rtl/nb_amo_operands.sv": ("atomics", "top_amo_ops 1"),
    "rtl/nb_regs.sv": ("registers", "top_registers 1"),
    "rtl/nb_ingress.sv": ("ingress and arbiter", "top_random_16core 1"),
    "rtl/nb_issue_arb.sv": ("ingress and arbiter", "top_random_16core 1"),
}
SYNTHESIS_TEST = {"ram": "ram_tiles"}

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("ge-to-gt", r" >= ", " > "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-bitor", r" & ", " | "),
    ("bitor-to-bitand", r" \| ", " & "),
    ("xor-to-or", r" \^ ", " | "),
]

# Lines that are no statement: declarations, ports, labels, checks
SKIP = re.compile(
    r"^\s*(//|$|`|module\b|endmodule|import\b|package\b|endpackage|parameter\b|localparam\b|"
    r"typedef\b|input\b|output\b|logic\b|bit\b|int\b|nb_\w+_t\s|nb_\w+_e\s|function\b|endfunction|"
    r"task\b|endtask|begin\b|end\b|else\s*$|default:\s*;|\.\w+\s*\(|\)|assert\b|cover\b|\$|for\b)"
)

# A control line decides, sequences or sets a flag; the rest carry data
CONTROL = re.compile(
    r"\b(if|case|unique)\b|valid|ready|state|count|credit|grant|busy|pop|push|head|tail|full|"
    r"empty|issue|room|done|pending|step|due|first|last|\b(en|we)\b|_en\b|_we\b|1'b[01];"
)


def shuf(items, seed):
    """Order items with shuf from a fixed random source."""
    source = os.path.join(ROOT, "build", "mutants", f"random_source_{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    text = "".join(f"{item}\n" for item in items)
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                         text=True, check=True)
    return out.stdout.splitlines()


def synthesis_lines(lines):
    """Line numbers in the `else branch of `ifndef SYNTHESIS"""
    inside = set()
    state = None
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            state = "model"
        elif stripped.startswith("`else") and state == "model":
            state = "synthesis"
        elif stripped.startswith("`endif"):
            state = None
        elif state == "synthesis":
            inside.add(number)
    return inside


def candidates(areas):
    found = []
    for path, (area, unit) in FILES.items():
        if area not in areas:
            continue
        with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        synthesis = synthesis_lines(lines)
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0].rstrip()
            if SKIP.match(code) or '"' in code:
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            test = SYNTHESIS_TEST.get(unit, unit) if number in synthesis else unit
            if not test.startswith("top_"):
                test = f"tb_{test}"
            found.append((path, number, code, kind, test))
    return found


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE, encoding="utf-8") as handle:
            for text in handle:
                if text.startswith("#") or text.startswith("id\t") or not text.strip():
                    continue
                rows.append(text.rstrip("\n").split("\t"))
    return rows


HEADER = """\
# Mutants: deliberate test bugs, one line each. dv/mutants/run.py applies each
# to a copy of the tree and runs the named test against it (a unit testbench
# tb_<unit>, or a top-level test with its seed and plusargs); the design
# itself is never changed. Rows are drawn by dv/mutants/draw.py, which only
# appends. A row leaves only if it does not build or its line is gone. The
# test named by the draw may be replaced by hand with one that checks what
# the line drives, and the result column is written by run.py --record.
id\tfile\tline\tkind\toperator\told\tnew\ttest\tresult
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--per-file", action="store_true", help="one row from each file of the areas drawn")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row[1], row[5].strip()) for row in rows}
    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)

    # Draw from the areas that have no rows yet
    drawn_areas = {FILES[row[1]][0] for row in rows if row[1] in FILES}
    areas = sorted({area for area, _ in FILES.values()} - drawn_areas)
    print("areas: " + ", ".join(areas), file=sys.stderr)
    pool = [c for c in candidates(areas) if (c[0], c[2].strip()) not in taken]
    chooser = random.Random(args.seed)
    drawn = []
    kinds = ["control"] * (args.count - args.count // 2) + ["data"] * (args.count // 2)
    if args.per_file:
        files = shuf(sorted({c[0] for c in pool}), args.seed)
        if len(files) != args.count:
            sys.exit(f"{len(files)} files to draw from, {args.count} rows wanted")
        for path, kind in zip(files, kinds):
            keys = [f"{c[0]}:{c[1]}" for c in pool if c[0] == path and c[3] == kind]
            if not keys:
                sys.exit(f"no {kind} line left in {path}")
            number = int(shuf(keys, args.seed)[0].rsplit(":", 1)[1])
            drawn.append(next(c for c in pool if c[0] == path and c[1] == number))
    for kind, count in () if args.per_file else (("control", kinds.count("control")), ("data", kinds.count("data"))):
        keys = [f"{c[0]}:{c[1]}" for c in pool if c[3] == kind]
        if len(keys) < count:
            sys.exit(f"only {len(keys)} {kind} lines left, {count} wanted")
        for key in shuf(keys, args.seed)[:count]:
            path, number = key.rsplit(":", 1)
            drawn.append(next(c for c in pool if c[0] == path and c[1] == int(number)))

    new_rows = []
    for path, number, code, kind, test in drawn:
        order = OPERATORS[:]
        chooser.shuffle(order)
        for name, pattern, replacement in order:
            if re.search(pattern, code):
                mutated = re.sub(pattern, replacement, code, count=1)
                break
        new_rows.append([f"M{next_id:02d}", path, str(number), kind, name, code.strip(), mutated.strip(), test,
                         "not run"])
        next_id += 1

    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a", encoding="utf-8") as handle:
        if write_header:
            handle.write(HEADER)
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print("\t".join(row))


if __name__ == "__main__":
    main()
