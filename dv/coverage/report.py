#!/usr/bin/env python3
"""Merge the coverage data of a make coverage run and print the RTL's figures."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

REQUIRED_PERCENT = 90.0


class CoverageError(Exception):
    pass


def read_exclusions(path):
    exclusions = []
    pattern = re.compile(r"^(\S+)\s+(\*|\d+(?:-\d+)?)\s+(\S.*)$")
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise CoverageError(f"{path}:{number}: expected '<file> <line|first-last|*> <reason>'")
            file_glob, lines, reason = match.groups()
            if lines == "*":
                first, last = 0, sys.maxsize
            else:
                first, _, last = lines.partition("-")
                first = int(first)
                last = int(last) if last else first
            exclusions.append({"where": f"{path}:{number}", "glob": file_glob,
                               "first": first, "last": last, "reason": reason,
                               "used": False})
    return exclusions


def excluded(exclusions, path, line):
    for exclusion in exclusions:
        if fnmatch.fnmatch(path, exclusion["glob"]) and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] = True
            return True
    return False


def check_data_files(build):
    results = sorted(glob.glob(os.path.join(build, "results", "*")))
    if not results:
        raise CoverageError(f"no test results in {build}/results")
    data = []
    failed = []
    for result in results:
        key = os.path.basename(result)
        with open(result) as handle:
            status = handle.read().split(None, 1)
        path = os.path.join(build, "data", key + ".dat")
        if os.path.exists(path) and os.path.getsize(path) > 0:
            data.append(path)
        elif status and status[0] == "PASS":
            raise CoverageError(f"{key} passed but wrote no coverage data ({path})")
        else:
            failed.append(key)
    return data, failed


def run_tool(arguments):
    completed = subprocess.run(["verilator_coverage"] + arguments, capture_output=True, text=True)
    if completed.returncode != 0:
        raise CoverageError("verilator_coverage " + " ".join(arguments[:3]) + " ... failed:\n"
                            + completed.stdout + completed.stderr)


def relative(path, root):
    return os.path.relpath(os.path.realpath(os.path.join(root, path)), root)


def read_info(path, root):
    """Per file, {line: hits} from the lcov data that verilator_coverage writes."""
    files = {}
    current = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text.startswith("SF:"):
                current = files.setdefault(relative(text[3:], root), {})
            elif text.startswith("DA:"):
                line, hits = text[3:].split(",")[:2]
                current[int(line)] = current.get(int(line), 0) + int(hits)
            elif text == "end_of_record":
                current = None
            elif re.match(r"^(TN|BRDA|BRF|BRH|LF|LH):", text) or not text:
                continue
            else:
                raise CoverageError(f"{path}:{number}: unexpected line '{text}'")
    return files


def read_points(path, root):
    """Branch arms per file as {(line, column, arm): hits}, and cover points as {name: hits}.

    Every instance of a module has its own points, and a point counts as hit
    when any instance hit it.
    """
    branches = {}
    points = {}
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                raise CoverageError(f"{path}:{number}: unexpected coverage record")
            items = [item.split("\x02", 1) for item in match.group(1).split("\x01") if item]
            if any(len(item) != 2 for item in items):
                raise CoverageError(f"{path}:{number}: unexpected coverage record")
            fields = dict(items)
            hits = int(match.group(2))
            kind = fields.get("page", "").split("/")[0]
            if kind == "v_branch":
                name = relative(fields["f"], root)
                point = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                file_branches = branches.setdefault(name, {})
                file_branches[point] = max(file_branches.get(point, 0), hits)
            elif kind == "v_user":
                name = f"{fields.get('o', '?')} ({fields.get('f', '?')}:{fields.get('l', '?')})"
                points[name] = max(points.get(name, 0), hits)
            elif kind not in ("v_line", "v_toggle", "v_expr"):
                raise CoverageError(f"{path}:{number}: unknown coverage type '{kind}'")
    return branches, points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    arguments = parser.parse_args()
    root = os.path.realpath(os.path.join(os.path.dirname(__file__), "..", ".."))

    exclusions = read_exclusions(arguments.exclusions)
    data, failed = check_data_files(arguments.build)
    merged = os.path.join(arguments.build, "merged.dat")
    info = os.path.join(arguments.build, "merged.info")
    run_tool(["--write", merged] + data)
    run_tool(["--write-info", info, merged])
    files = read_info(info, root)
    branches, points = read_points(merged, root)

    # Per-file table of the RTL
    rows = []
    total = {"line_hit": 0, "lines": 0, "branch_hit": 0, "branches": 0}
    for name in sorted(set(files) | set(branches)):
        if not name.startswith("rtl/"):
            continue
        lines = [hits for line, hits in files.get(name, {}).items()
                 if not excluded(exclusions, name, line)]
        arms = [hits for point, hits in branches.get(name, {}).items()
                if not excluded(exclusions, name, point[0])]
        if not lines and not arms:
            continue
        row = {"name": name,
               "line_hit": sum(1 for hits in lines if hits > 0), "lines": len(lines),
               "branch_hit": sum(1 for hits in arms if hits > 0), "branches": len(arms)}
        rows.append(row)
        for field in total:
            total[field] += row[field]
    if not rows:
        raise CoverageError("the merged data holds no line of rtl/")

    print(f"{'file':36} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    for row in rows + [dict(total, name="total")]:
        print(f"{row['name']:36} {row['line_hit']:>7}/{row['lines']:<7} {percent(row['line_hit'], row['lines']):6.1f}%"
              f" {row['branch_hit']:>7}/{row['branches']:<7} {percent(row['branch_hit'], row['branches']):6.1f}%")

    # Cover points
    hit_points = sum(1 for hits in points.values() if hits > 0)
    print(f"cover points: {hit_points} of {len(points)} hit")
    for name, hits in sorted(points.items()):
        if hits == 0:
            print(f"  never hit: {name}")

    # Notes on what the figures leave out
    for key in failed:
        print(f"no coverage data from {key}: the test failed before writing it")
    for exclusion in exclusions:
        if not exclusion["used"]:
            print(f"{exclusion['where']}: exclusion matches no line of the data, take it out")

    # Against the requirement
    line_percent = percent(total["line_hit"], total["lines"])
    branch_percent = percent(total["branch_hit"], total["branches"])
    verdicts = [
        ("line coverage", f"{line_percent:.1f}%", line_percent >= REQUIRED_PERCENT),
        ("branch coverage", f"{branch_percent:.1f}%", total["branches"] > 0 and branch_percent >= REQUIRED_PERCENT),
        ("cover points", f"{hit_points} of {len(points)} hit", len(points) > 0 and hit_points == len(points)),
    ]
    for what, figure, met in verdicts:
        target = "every declared point" if what == "cover points" else f"{REQUIRED_PERCENT:.0f}%"
        print(f"{what} {figure} against {target}: {'met' if met else 'UNMET'}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        sys.exit(1)
