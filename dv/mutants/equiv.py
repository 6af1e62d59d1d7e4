#!/usr/bin/env python3
"""Prove a mutant equivalent to the original module with eqy.

    dv/mutants/equiv.py M19

The module is the one the mutated file defines, read with the files of the
row's unit test (checkers left out) and with its submodules as black boxes. The proof runs in build/mutants/eqy_<id>
and its verdict is eqy's exit status.
"""

import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: equiv.py <mutant id>")
    rows = [row for row in run.read_table() if row["id"] == sys.argv[1]]
    if not rows:
        sys.exit(f"no row {sys.argv[1]} in the table")
    row = rows[0]
    work = os.path.join(run.WORK, f"eqy_{row['id']}")
    gate = os.path.join(work, "gate")
    run.copy_tree(gate)
    if not run.apply(gate, row):
        sys.exit("old text not found")

    with open(os.path.join(run.ROOT, row["file"]), encoding="utf-8") as handle:
        top = re.search(r"^module\s+(\w+)", handle.read(), re.M).group(1)
    unit = row["test"][len("tb_"):]
    with open(os.path.join(run.ROOT, "dv", "unit", unit, "files.f"), encoding="utf-8") as handle:
        files = [line.strip() for line in handle if line.strip().startswith("rtl/") and "/chk/" not in line]

    # The modules below the mutated one are the same on both sides, so they
    # are kept as black boxes. Their inputs are then checked as outputs and
    # their outputs are free, which is a stronger claim than the whole tree.
    def script(root):
        paths = " ".join(os.path.join(root, name) for name in files)
        return (f"read_slang -D SYNTHESIS --keep-hierarchy --top {top} {paths}\nblackbox {top} %n\n"
                f"prep -top {top}\nmemory_map\nopt_clean\n")

    config = os.path.join(work, f"{row['id']}.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write("[gold]\n" + script(run.ROOT) + "\n[gate]\n" + script(gate) + "\n")
        handle.write("[strategy sat]\nuse sat\ndepth 5\n")
    result = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "run"), config], cwd=work)
    print(f"{row['id']}: eqy {'proved the mutant equivalent' if result.returncode == 0 else 'found no proof'}")
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
