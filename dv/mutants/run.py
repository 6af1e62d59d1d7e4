#!/usr/bin/env python3
"""Run every mutant of table.tsv against its unit test, each on a copy of
the tree, and write build/mutants/results.tsv.

A mutant is killed when its test prints TEST FAILED or stops on a failed
assertion (the testbench watchdog prints TEST FAILED too). A build error, a
wall-clock time-out (of the build or the run) or a crash without a failed
check is no kill. Each unit
test first runs on an unchanged copy, and its mutants are not run if that
fails.

    dv/mutants/run.py [--jobs N] [--only M01,M02] [--units data_array,ram]
"""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
MAX_WAIVERS = 2
WORK = os.path.join(ROOT, "build", "mutants")
RESULTS = os.path.join(WORK, "results.tsv")

VFLAGS = ["--binary", "--timing", "--assert", "--timescale", "1ns/1ps", "-Wno-fatal", "--x-assign", "unique",
          "--x-initial", "unique", "-j", "2", "-CFLAGS", "-O0"]
BUILD_TIMEOUT = int(os.environ.get("MUTANT_BUILD_TIMEOUT", "900"))
RUN_TIMEOUT = 300


def read_table():
    rows = []
    with open(TABLE, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#") or text.startswith("id\t") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 8:
                sys.exit(f"table row with {len(fields)} fields: {text.strip()}")
            rows.append(dict(zip(("id", "file", "line", "kind", "operator", "old", "new", "test"), fields)))
    return rows


def read_waivers():
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS, encoding="utf-8") as handle:
            for text in handle:
                if text.startswith("#") or text.startswith("id\t") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if len(fields) != 2 or not fields[1].strip():
                    sys.exit(f"waiver without a reason: {text.strip()}")
                waivers[fields[0]] = fields[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    return waivers


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(dest, folder),
                        ignore=shutil.ignore_patterns("mutants"))


def apply(src, row):
    """Replace the row's old text on the matching line nearest its line number."""
    path = os.path.join(src, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    matches = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


def build_and_run(name, src, test, seed=1):
    """Returns (outcome, detail, seconds)."""
    start = time.time()
    unit = test[len("tb_"):]
    obj = os.path.join(os.path.dirname(src), "obj")
    log = os.path.join(os.path.dirname(src), "build.log")
    command = ["verilator", *VFLAGS, "--top-module", test, "-f", f"dv/unit/{unit}/files.f", "-Mdir", obj,
               "-o", f"V{test}"]
    # The build runs in its own process group, so a time-out stops the
    # compilers that make started too.
    with open(log, "w", encoding="utf-8") as handle:
        process = subprocess.Popen(command, cwd=src, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            built = process.wait(timeout=BUILD_TIMEOUT) == 0
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "build-timeout", f"no binary after {BUILD_TIMEOUT} s", time.time() - start
    if not built:
        return "no-build", f"see {os.path.relpath(log, ROOT)}", time.time() - start

    run_log = os.path.join(os.path.dirname(src), "run.log")
    try:
        with open(run_log, "w", encoding="utf-8") as handle:
            status = subprocess.run([os.path.join(obj, f"V{test}"), f"+seed={seed}", f"+verilator+seed+{seed}",
                                     "+verilator+rand+reset+2"], cwd=src, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=RUN_TIMEOUT).returncode
    except subprocess.TimeoutExpired:
        return "timeout", f"no result after {RUN_TIMEOUT} s", time.time() - start
    with open(run_log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    failed = [line for line in text.splitlines()
              if line.startswith("TEST FAILED") or "Assertion failed" in line]
    if failed:
        return "killed", failed[0][:160], time.time() - start
    if status == 0 and "TEST PASSED" in text.splitlines():
        return "survived", "TEST PASSED", time.time() - start
    return "crash", f"exit status {status} without a failed check", time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--only", default="")
    parser.add_argument("--units", default="")
    args = parser.parse_args()

    rows = read_table()
    waivers = read_waivers()
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        wanted = {f"tb_{unit}" for unit in args.units.split(",")}
        rows = [row for row in rows if row["test"] in wanted]
    os.makedirs(WORK, exist_ok=True)
    started = time.time()

    def baseline(test):
        src = os.path.join(WORK, f"base_{test}", "src")
        copy_tree(src)
        return test, build_and_run(f"base_{test}", src, test)

    def mutant(row):
        src = os.path.join(WORK, row["id"], "src")
        copy_tree(src)
        if not apply(src, row):
            return row, ("line-gone", "old text not found", 0.0)
        return row, build_and_run(row["id"], src, row["test"])

    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = dict(pool.map(baseline, tests))
        good = {test for test, result in base.items() if result[0] == "survived"}
        for test in tests:
            print(f"baseline {test}: {'passes' if test in good else base[test][0] + ', ' + base[test][1]}")
        results = list(pool.map(mutant, [row for row in rows if row["test"] in good]))
    skipped = [(row, ("not-run", "unit test fails unchanged", 0.0)) for row in rows if row["test"] not in good]

    counts = {}
    with open(RESULTS, "w", encoding="utf-8") as handle:
        handle.write("# Written by dv/mutants/run.py\n")
        handle.write("id\tfile\tline\ttest\toutcome\tseconds\tdetail\n")
        for row, (outcome, detail, seconds) in sorted(results + skipped, key=lambda item: item[0]["id"]):
            if outcome == "survived" and row["id"] in waivers:
                outcome, detail = "waived", waivers[row["id"]]
            counts[outcome] = counts.get(outcome, 0) + 1
            line = f"{row['id']}\t{row['file']}\t{row['line']}\t{row['test']}\t{outcome}\t{seconds:.0f}\t{detail}"
            handle.write(line + "\n")
            print(line)
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"{len(rows)} mutants: {summary}; {time.time() - started:.0f} s")
    if counts.get("no-build") or counts.get("line-gone"):
        print("rows that do not build or whose line is gone leave the table")
    # Survivors need a new test or a waiver; anything not decided fails the
    # run.
    undecided = sum(counts.get(outcome, 0)
                    for outcome in ("survived", "timeout", "build-timeout", "crash", "not-run"))
    sys.exit(1 if undecided else 0)


if __name__ == "__main__":
    main()
