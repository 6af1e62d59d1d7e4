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


def suite_keys(root):
    """Result names of every test of make test, as dv/run_tests.sh writes them."""
    keys = [f"tb_{os.path.basename(os.path.dirname(path))}"
            for path in glob.glob(os.path.join(root, "dv", "unit", "*", "files.f"))]
    with open(os.path.join(root, "dv", "tests", "cases", "top_tests.txt")) as handle:
        for text in handle:
            fields = text.split()
            if fields and not fields[0].startswith("#"):
                keys.append(f"{fields[0]}_{fields[1]}")
    return sorted(keys)


def declared_points(root):
    """Every cover property of the testbench and checkers, as {(file, line): label}."""
    declared = {}
    pattern = re.compile(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b")
    comment = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
    for top in ("rtl", os.path.join("dv", "tb")):
        for path in glob.glob(os.path.join(root, top, "**", "*.sv*"), recursive=True):
            with open(path, encoding="latin-1") as handle:
                text = comment.sub(lambda found: "\n" * found.group(0).count("\n"), handle.read())
            for match in pattern.finditer(text):
                start = match.start(0) if match.group(1) is None else text.index("cover", match.end(1))
                line = text.count("\n", 0, start) + 1
                declared[(os.path.relpath(path, root), line)] = match.group(1) or "cover"
    return declared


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
    if not data:
        raise CoverageError(f"no coverage data in {build}/data")

    # verilator_coverage skips a line it cannot read, so each file is read here first
    record = re.compile(r"^(#.*|C '.*' \d+)$")
    for path in data:
        with open(path, encoding="latin-1") as handle:
            for number, text in enumerate(handle, 1):
                if not record.match(text.rstrip("\n")):
                    raise CoverageError(f"{path}:{number}: unexpected coverage record")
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
    labels = {}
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
                name = (relative(fields["f"], root), int(fields["l"]))
                labels[name] = fields["o"]
                points[name] = max(points.get(name, 0), hits)
            elif kind not in ("v_line", "v_toggle", "v_expr"):
                raise CoverageError(f"{path}:{number}: unknown coverage type '{kind}'")
    return branches, points, labels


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
    present = {os.path.basename(path) for path in glob.glob(os.path.join(arguments.build, "results", "*"))}
    missing = [key for key in suite_keys(root) if key not in present]
    merged = os.path.join(arguments.build, "merged.dat")
    info = os.path.join(arguments.build, "merged.info")
    run_tool(["--write", merged] + data)
    run_tool(["--write-info", info, merged])
    files = read_info(info, root)
    branches, points, labels = read_points(merged, root)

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

    # Cover points: a declared point that no build counted is missed too
    for point, label in declared_points(root).items():
        points.setdefault(point, 0)
        labels.setdefault(point, label)
    hit_points = sum(1 for hits in points.values() if hits > 0)
    print(f"cover points: {hit_points} of {len(points)} hit")
    for (path, line), hits in sorted(points.items()):
        if hits == 0:
            print(f"  never hit: {labels[(path, line)]} ({path}:{line})")

    # Notes on what the figures leave out
    for key in missing:
        print(f"no result of {key}: the test did not run")
    for key in failed:
        print(f"no coverage data from {key}: the test failed before writing it")
    for exclusion in exclusions:
        if not exclusion["used"]:
            print(f"{exclusion['where']}: exclusion matches no line of the data, take it out")

    # Against the requirement
    line_percent = percent(total["line_hit"], total["lines"])
    branch_percent = percent(total["branch_hit"], total["branches"])
    suite = suite_keys(root)
    verdicts = [
        ("line coverage", f"{line_percent:.1f}%", f"{REQUIRED_PERCENT:.0f}%",
         line_percent >= REQUIRED_PERCENT),
        ("branch coverage", f"{branch_percent:.1f}%", f"{REQUIRED_PERCENT:.0f}%",
         total["branches"] > 0 and branch_percent >= REQUIRED_PERCENT),
        ("cover points", f"{hit_points} of {len(points)} hit", "every declared point",
         len(points) > 0 and hit_points == len(points)),
        ("tests run", f"{len(suite) - len(missing)} of {len(suite)}", "every test of make test",
         not missing),
    ]
    unmet = 0
    for what, figure, target, met in verdicts:
        print(f"{what} {figure} against {target}: {'met' if met else 'UNMET'}")
        unmet += not met
    if unmet:
        print(f"coverage: {unmet} target{'s' if unmet > 1 else ''} unmet", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        sys.exit(1)
