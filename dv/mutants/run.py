#!/usr/bin/env python3
"""Run every mutant of table.tsv against its test, each on a copy of the
tree, and write build/mutants/results.tsv.

A row's test is a unit testbench (tb_<unit>) or a top-level test with its
seed and plusargs (top_flows 1 +arg). A top-level mutant gets a tb_top build
of its own. A mutant is killed when its test prints TEST FAILED or stops on a
failed assertion (the testbench watchdog prints TEST FAILED too). A build
error, a time-out (of the build, or the CPU limit of the run) or a crash without a
failed check is no kill. Each test first runs on an unchanged copy, and its
mutants are not run if that fails. Rows of proofs.tsv rerun their eqy proof
instead, and rows whose test is a known issue are held out.

The top-level build of make test serves as the tb_top baseline when its
flags and the hashes of its sources match this tree, and its objects are
taken for every generated file a mutant leaves unchanged. Its flags include
the coverage counters, so every build here carries them too, and a run
writes its coverage data to /dev/null. With --wait-test-build the run
starts beside make test: the unit rows go at once, and the tb_top rows wait
for the top-level build of that make test.

    dv/mutants/run.py [--jobs N] [--top-jobs N] [--only M01,M02] [--units data_array,ram,top] [--record]
                      [--test-build build/test/top] [--wait-test-build]
"""

import argparse
import base64
import concurrent.futures
import filecmp
import hashlib
import os
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
OPEN = os.path.join(ROOT, "dv", "mutants", "open.tsv")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs.tsv")
KNOWN_ISSUES = os.path.join(ROOT, "dv", "tests", "cases", "known_issues.txt")
MAX_WAIVERS = 2
WORK = os.path.join(ROOT, "build", "mutants")
RESULTS = os.path.join(WORK, "results.tsv")
COLUMNS = ("id", "file", "line", "kind", "operator", "old", "new", "test", "result")

# The top-level flags are those of dv/run_tests.sh, coverage counters
# included, so that the objects of make test fit. Verilator is left before
# the C++ compile, which frees its memory (about 1.7 GB for tb_top) for the
# compilers.
VFLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "--timescale", "1ns/1ps", "-Wno-fatal", "--x-assign",
          "unique", "--x-initial", "unique", "--coverage-line", "--coverage-user"]
JOBS_FLAGS = ["-j", "2"]
TOP_VFLAGS = ["-GLLC_SETS=256", "--output-groups", "0", "-CFLAGS", "-O0", "--top-module", "tb_top", "-f",
              "dv/tb/files.f"]
UNIT_VFLAGS = ["-CFLAGS", "-O0"]
TEST_BUILD = os.path.join(ROOT, "build", "test", "top")
BUILD_TIMEOUT = int(os.environ.get("MUTANT_BUILD_TIMEOUT", "900"))
TOP_BUILD_TIMEOUT = int(os.environ.get("MUTANT_TOP_BUILD_TIMEOUT", "3600"))
# Runs are limited in CPU seconds, because on a loaded machine a top-level
# test can take seven times its CPU time. The wall-clock limit only catches
# a run that blocks without running.
RUN_TIMEOUT = 300
TOP_RUN_TIMEOUT = 600
RUN_WALL_LIMIT = 14400
PROOF_TIMEOUT = 900

# A tb_top build peaks at a few GB, so top builds wait for this much memory,
# and a third one at once for twice as much
TOP_BUILD_MEMORY_GB = 5
TOP_BUILD_DISK_GB = 4
EXTRA_SLOT_SPACING = 120
COMPILE_JOBS_WIDE = 8
COMPILE_FILES_PER_JOB = 20
COMPILE_JOB_MEMORY_GB = 1.5


def read_table():
    rows = []
    with open(TABLE, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#") or text.startswith("id\t") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) not in (8, 9):
                sys.exit(f"table row with {len(fields)} fields: {text.strip()}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def record(results):
    """Write each outcome into the result column of its table row."""
    outcome = {row["id"]: result[0] for row, result in results}
    with open(TABLE, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    for index, text in enumerate(lines):
        if text.startswith("id\t"):
            lines[index] = "\t".join(COLUMNS)
        elif text and not text.startswith("#"):
            fields = (text.split("\t") + ["not run"])[:9]
            if fields[0] in outcome:
                fields[8] = outcome[fields[0]]
            lines[index] = "\t".join(fields)
    with open(TABLE, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def read_open():
    """Survivors that still owe a test, listed as known issues"""
    owed = {}
    if os.path.exists(OPEN):
        with open(OPEN, encoding="utf-8") as handle:
            for text in handle:
                if text.startswith("#") or text.startswith("id\t") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if len(fields) != 2 or not fields[1].strip():
                    sys.exit(f"open survivor without a reason: {text.strip()}")
                owed[fields[0]] = fields[1]
    return owed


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


def read_proofs():
    """Rows whose survival rests on an eqy proof, which is rerun every time."""
    proofs = {}
    if os.path.exists(PROOFS):
        with open(PROOFS, encoding="utf-8") as handle:
            for text in handle:
                if text.startswith("#") or text.startswith("id\t") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if len(fields) != 2 or not fields[1].strip():
                    sys.exit(f"proof row without a reason: {text.strip()}")
                proofs[fields[0]] = fields[1]
    return proofs


def known_failing():
    """Tests listed in the known-issues file, as name:seed; their rows are held out."""
    names = set()
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES, encoding="utf-8") as handle:
            names = {text.split("|")[0].strip() for text in handle if text.strip() and not text.startswith("#")}
    return names


def listed_name(test):
    """A row's test as the known-issues file names it; unit testbenches run on seed 1."""
    fields = test.split()
    return f"{fields[0]}:1" if fields[0].startswith("tb_") else f"{fields[0]}:{fields[1]}"


def prove(row):
    """Run the row's eqy proof; returns (outcome, detail, seconds)."""
    start = time.time()
    log = os.path.join(WORK, f"eqy_{row['id']}.log")
    try:
        with open(log, "w", encoding="utf-8") as handle:
            status = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "mutants", "equiv.py"), row["id"]],
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=PROOF_TIMEOUT).returncode
    except subprocess.TimeoutExpired:
        return "proof-timeout", f"eqy undecided after {PROOF_TIMEOUT} s", time.time() - start
    if status == 0:
        return "equivalent", "eqy proved the mutant equivalent", time.time() - start
    return "no-proof", f"eqy exit status {status}, see {os.path.relpath(log, ROOT)}", time.time() - start


def tree_digest(root):
    """Digest of the rtl and dv files that copy_tree takes from root."""
    names = []
    for folder in ("rtl", "dv"):
        for path, dirs, files in os.walk(os.path.join(root, folder)):
            dirs[:] = [name for name in dirs if name != "mutants"]
            names += [os.path.relpath(os.path.join(path, name), root) for name in files if name != "mutants"]
    digest = hashlib.sha256()
    for name in sorted(names):
        digest.update(name.encode())
        with open(os.path.join(root, name), "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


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


def parse_test(test):
    """(build name, plusargs) of a row's test."""
    if test.startswith("tb_"):
        return test, ["+seed=1", "+verilator+seed+1"]
    name, seed, *extra = test.split()
    # The plusargs of the test's line in make test come first, so that a row
    # runs its test exactly as the suite does
    listed = []
    with open(os.path.join(ROOT, "dv", "tests", "cases", "top_tests.txt"), encoding="utf-8") as handle:
        for text in handle:
            fields = text.split()
            if len(fields) >= 2 and fields[0] == name and fields[1] == seed:
                listed = [arg for arg in fields[2:] if arg not in extra]
                break
    return "tb_top", [f"+test={name}", f"+seed={seed}", f"+verilator+seed+{seed}", *listed, *extra]


def available_gb():
    with open("/proc/meminfo", encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("MemAvailable:"):
                return int(text.split()[1]) / (1 << 20)
    return 0.0


def free_disk_gb():
    usage = shutil.disk_usage(WORK if os.path.isdir(WORK) else ROOT)
    return usage.free / (1 << 30)


class TopSlots:
    """Admits tb_top builds: up to two while memory and disk allow, more only
    with room for two builds and some time after the last one started."""

    def __init__(self, limit):
        self.limit = limit
        self.running = 0
        self.last_start = 0.0
        self.ready = threading.Condition()

    def admit(self):
        if self.running >= self.limit or free_disk_gb() < TOP_BUILD_DISK_GB:
            return False
        if self.running < 2:
            return available_gb() >= TOP_BUILD_MEMORY_GB
        # A build started a minute ago has not reached its peak yet
        return (available_gb() >= 2 * TOP_BUILD_MEMORY_GB
                and time.time() - self.last_start > EXTRA_SLOT_SPACING)

    def acquire(self, deadline):
        with self.ready:
            while not self.admit():
                if time.time() > deadline:
                    return False
                self.ready.wait(30)
            self.running += 1
            self.last_start = time.time()
            return True

    def release(self):
        with self.ready:
            self.running -= 1
            self.ready.notify_all()


top_slots = TopSlots(1)


def verilator_hash(path):
    """Verilator's content hash of a source file, as in its V<top>__verFiles.dat"""
    with open(path, "rb") as handle:
        digest = hashlib.sha256(handle.read()).digest()[:30]
    return base64.b64encode(digest).decode().replace("+", "A").replace("/", "B")


def test_build_mismatch(folder):
    """Why the top-level build of make test in folder cannot be the baseline, or None when it can.

    Its command must be the one built here (-j and -Mdir aside), every source
    it read must hash as in this tree, and Verilator must be the same binary.
    """
    stamp = os.path.join(folder, "Vtb_top__verFiles.dat")
    if not os.path.isfile(os.path.join(folder, "Vtb_top")) or not os.path.isfile(stamp):
        return f"no finished build in {folder}"
    try:
        return stamp_mismatch(stamp)
    except (OSError, ValueError, IndexError) as error:
        return f"{stamp} does not read: {error}"


def expected_command(top):
    """The Verilator command of a build here, None where any value will do"""
    if top == "tb_top":
        return ["verilator", *VFLAGS, "-j", None, *TOP_VFLAGS, "-Mdir", None, "-o", "Vtb_top"]
    return ["verilator", *VFLAGS, "-j", None, *UNIT_VFLAGS, "--top-module", top, "-f",
            f"dv/unit/{top[len('tb_'):]}/files.f", "-Mdir", None, "-o", f"V{top}"]


def flags_mismatch(text, top):
    command = ["verilator", *shlex.split(shlex.split(text[2:])[0])]
    expected = expected_command(top)
    if len(command) != len(expected) or any(want not in (None, got) for want, got in zip(expected, command)):
        return f"its flags differ: {' '.join(command[1:])}"
    return None


def built_with_these_flags(obj, top):
    """Whether the build in obj ran the Verilator command of a build here"""
    try:
        with open(os.path.join(obj, f"V{top}__verFiles.dat"), encoding="utf-8") as handle:
            return any(text.startswith("C ") and not flags_mismatch(text, top) for text in handle)
    except (OSError, ValueError) as error:
        print(f"{obj}: {error}", flush=True)
        return False


def stamp_mismatch(stamp):
    sources = 0
    with open(stamp, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("C "):
                mismatch = flags_mismatch(text, "tb_top")
                if mismatch:
                    return mismatch
            elif text.startswith("S "):
                fields = shlex.split(text)
                name = fields[8] if os.path.isabs(fields[8]) else os.path.join(ROOT, fields[8])
                if not os.path.isfile(name):
                    return f"{fields[8]} is gone"
                if fields[7] == "unhashed":
                    status = os.stat(name)
                    if status.st_size != int(fields[1]) or status.st_mtime_ns != int(fields[5]) * 10**9 + int(fields[6]):
                        return f"{fields[8]} changed"
                elif verilator_hash(name) != fields[7]:
                    return f"{fields[8]} differs from this tree"
                sources += 1
    return None if sources else f"no sources listed in {stamp}"


class BuildKilled(Exception):
    """A build command ended on a signal, which says nothing about the mutant."""


def first_to_go():
    """Make a build the kernel's first choice when memory runs out.

    Builds run beside the tests of make test in CI, and a killed build is
    started again, but a killed test would fail the run.
    """
    with open("/proc/self/oom_score_adj", "w", encoding="utf-8") as handle:
        handle.write("500")


def call(command, cwd, log, deadline, niced=True):
    """Run one build command in its own process group; returns True, False or None on time-out."""
    # The process group lets a time-out stop the compilers that make started
    with open(log, "a", encoding="utf-8") as handle:
        process = subprocess.Popen(["nice", *command] if niced else command, cwd=cwd, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True, preexec_fn=first_to_go)
        try:
            status = process.wait(timeout=max(1, deadline - time.time()))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
        handle.write(f"\n{command[0]} exit status {status}\n")
    # Verilator and make report a compiler killed by the kernel as a plain
    # failure, so the log is searched for it as well
    if status < 0 or status in (128 + signal.SIGKILL, 128 + signal.SIGTERM):
        raise BuildKilled(f"{command[0]} ended on a signal (status {status})")
    with open(log, encoding="utf-8", errors="replace") as handle:
        if any("Killed signal terminated program" in text or "signal 9" in text for text in handle):
            raise BuildKilled(f"{command[0]}: a compiler was killed")
    return status == 0


def same_makefile(mine, theirs):
    """Whether two generated makefiles differ in VM_USER_DIR alone.

    That folder is where Verilator ran, and with no user C++ files it changes
    nothing that make builds. Without this, every mutant build compiled
    Verilator's runtime again, because those objects depend on V<top>.mk.
    """
    def without_user_dir(path):
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        if "VM_USER_CLASSES = \\\n\n" not in text:
            return None
        start = text.find("VM_USER_DIR = \\\n")
        return text if start < 0 else text[:start] + text[text.find("\n\n", start):]

    mine_text = without_user_dir(mine)
    return mine_text is not None and mine_text == without_user_dir(theirs)


def reuse_objects(obj, base_obj):
    """Take the baseline's objects for every generated file that came out the same.

    Identical sources are dated before the copied objects, so make rebuilds
    exactly the objects whose source or headers differ, as a clean build would.
    Returns the number of objects taken.
    """
    now = time.time()
    for name in os.listdir(obj):
        mine = os.path.join(obj, name)
        theirs = os.path.join(base_obj, name)
        if os.path.isfile(theirs) and (filecmp.cmp(mine, theirs, shallow=False)
                                       or name.endswith(".mk") and same_makefile(mine, theirs)):
            os.utime(mine, (now - 7200, now - 7200))
    taken = 0
    for name in os.listdir(base_obj):
        stem, suffix = os.path.splitext(name)
        if suffix not in (".o", ".d", ".gch"):
            continue
        # Vtb_top__pch.h.fast.gch is made from Vtb_top__pch.h
        source = os.path.splitext(stem)[0] if suffix == ".gch" else stem + ".cpp"
        mine = os.path.join(obj, source)
        if os.path.exists(mine) and not filecmp.cmp(mine, os.path.join(base_obj, source), shallow=False):
            continue
        shutil.copy2(os.path.join(base_obj, name), os.path.join(obj, name))
        os.utime(os.path.join(obj, name), (now - 3600, now - 3600))
        taken += suffix != ".d"
    return taken


def build(src, top, base_obj=None):
    """Build one testbench in src; returns (outcome, detail) or None when built.

    A build killed by a signal (the kernel's out-of-memory killer) is started
    again after memory frees up, twice at most, and is otherwise reported as
    build-killed, which fails the run.
    """
    for attempt in range(3):
        try:
            return build_once(src, top, base_obj)
        except BuildKilled as killed:
            detail = str(killed)
            print(f"{os.path.relpath(src, ROOT)}: {detail}, build attempt {attempt + 1}", flush=True)
            wait_for_memory(TOP_BUILD_MEMORY_GB if top == "tb_top" else 1, BUILD_TIMEOUT)
    return "build-killed", detail


def wait_for_test_build(folder, since):
    """Wait until a make test started beside this run has finished its
    top-level build, or failed it.

    dv/run_tests.sh marks the end of that build with <folder>.done. A marker
    older than this run is left from an earlier make test.
    """
    marker = folder + ".done"
    deadline = time.time() + TOP_BUILD_TIMEOUT
    print(f"waiting for the top-level build of make test in {folder}", flush=True)
    while time.time() < deadline:
        if os.path.exists(marker) and os.stat(marker).st_mtime >= since:
            print(f"make test finished its top-level build after {time.time() - since:.0f} s", flush=True)
            return
        time.sleep(5)
    print(f"no top-level build of make test after {TOP_BUILD_TIMEOUT} s", flush=True)


def wait_for_memory(gigabytes, timeout):
    deadline = time.time() + timeout
    while available_gb() < gigabytes and time.time() < deadline:
        time.sleep(30)


def compile_jobs(obj, top):
    """Make jobs for a build: two, and more for a tb_top build that compiles
    most of its files again.

    A fault that changes a generated header recompiles every file that reads
    it, about 500 for tb_top, and at two jobs that one build outlasts every
    other row. It gets up to COMPILE_JOBS_WIDE jobs, one per
    COMPILE_FILES_PER_JOB files to compile and COMPILE_JOB_MEMORY_GB of
    available memory.
    """
    if top != "tb_top":
        return 2
    dry_run = subprocess.run(["make", "-n", "-C", obj, "-f", f"V{top}.mk"], stdout=subprocess.PIPE,
                             stderr=subprocess.DEVNULL, text=True, check=False)
    files = sum(1 for text in dry_run.stdout.splitlines() if " -c " in text and ".cpp" in text)
    jobs = max(2, min(COMPILE_JOBS_WIDE, files // COMPILE_FILES_PER_JOB, int(available_gb() / COMPILE_JOB_MEMORY_GB)))
    with open(os.path.join(os.path.dirname(obj), "build.log"), "a", encoding="utf-8") as handle:
        handle.write(f"\n{files} files to compile, make -j {jobs}\n")
    return jobs


def build_once(src, top, base_obj=None):
    """One build attempt: Verilator once, then make.

    With base_obj, the C++ of files that Verilator writes unchanged is not
    compiled again. Should make fail on the objects taken, it runs once more
    on none.
    """
    obj = os.path.join(os.path.dirname(src), "obj")
    log = os.path.join(os.path.dirname(src), "build.log")
    # A build cut off earlier leaves broken precompiled headers behind
    if os.path.exists(obj):
        shutil.rmtree(obj)
    open(log, "w", encoding="utf-8").close()
    if top == "tb_top":
        flags = [*VFLAGS, *JOBS_FLAGS, *TOP_VFLAGS]
        timeout = TOP_BUILD_TIMEOUT
    else:
        flags = [*VFLAGS, *JOBS_FLAGS, *UNIT_VFLAGS, "--top-module", top, "-f", f"dv/unit/{top[len('tb_'):]}/files.f"]
        timeout = BUILD_TIMEOUT
    deadline = time.time() + timeout
    # Unit builds stay niced, so that they never slow the top-level build of
    # a make test beside them. A tb_top build starts only after that build
    # and shares the cores with its tests on equal terms, or its compile
    # would wait for the last test.
    niced = top != "tb_top"
    built = call(["verilator", *flags, "-Mdir", obj, "-o", f"V{top}"], src, log, deadline, niced)
    taken = 0
    if built and base_obj and os.path.exists(os.path.join(base_obj, f"V{top}")):
        taken = reuse_objects(obj, base_obj)
        with open(log, "a", encoding="utf-8") as handle:
            handle.write(f"\n{taken} objects taken from {base_obj}\n")
    jobs = compile_jobs(obj, top) if built else 2
    make = ["make", "-C", obj, "-f", f"V{top}.mk", "-j", str(jobs)]
    if built:
        built = call(make, src, log, deadline, niced)
    if built is False and taken:
        for name in os.listdir(obj):
            if os.path.splitext(name)[1] in (".o", ".d", ".gch"):
                os.remove(os.path.join(obj, name))
        make[-1] = str(compile_jobs(obj, top))
        built = call(make, src, log, deadline, niced)
    if built is None:
        return "build-timeout", f"no binary after {timeout} s"
    if not built:
        return "no-build", f"see {os.path.relpath(log, ROOT)}"
    return None


def build_top(src, base_obj=None):
    deadline = time.time() + TOP_BUILD_TIMEOUT
    if not top_slots.acquire(deadline):
        return "build-timeout", (f"less than {TOP_BUILD_MEMORY_GB} GB of memory or {TOP_BUILD_DISK_GB} GB "
                                 f"of disk free for {TOP_BUILD_TIMEOUT} s")
    try:
        return build(src, "tb_top", base_obj)
    finally:
        top_slots.release()


def run_test(binary, cwd, test, run_log):
    """Run a built test; returns (outcome, detail)."""
    top, plusargs = parse_test(test)
    timeout = TOP_RUN_TIMEOUT if top == "tb_top" else RUN_TIMEOUT
    # A run killed by a signal without a failed check says nothing about the
    # mutant, so it runs once more
    for _ in range(2):
        try:
            with open(run_log, "w", encoding="utf-8") as handle:
                # The coverage data of a mutant run are of no use
                status = subprocess.run([binary, *plusargs, "+verilator+rand+reset+2",
                                         "+verilator+coverage+file+/dev/null"], cwd=cwd, stdout=handle,
                                        stderr=subprocess.STDOUT, timeout=RUN_WALL_LIMIT,
                                        preexec_fn=lambda: resource.setrlimit(
                                            resource.RLIMIT_CPU, (timeout, resource.RLIM_INFINITY))).returncode
        except subprocess.TimeoutExpired:
            return "timeout", f"no result after {RUN_WALL_LIMIT} s"
        if status == -signal.SIGXCPU:
            return "timeout", f"CPU limit of {timeout} s reached"
        with open(run_log, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        failed = [line for line in text.splitlines()
                  if line.startswith("TEST FAILED") or "Assertion failed" in line]
        if failed:
            return "killed", failed[0][:160]
        if status == 0 and "TEST PASSED" in text.splitlines():
            return "survived", "TEST PASSED"
        if status not in (-signal.SIGKILL, -signal.SIGTERM):
            break
        wait_for_memory(1, RUN_TIMEOUT)
    return "crash", f"exit status {status} without a failed check"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--only", default="")
    parser.add_argument("--top-jobs", type=int, default=1, help="tb_top builds at once")
    parser.add_argument("--units", default="")
    parser.add_argument("--test-build", default=TEST_BUILD,
                        help="top-level build of make test to start from; empty for none")
    parser.add_argument("--wait-test-build", action="store_true",
                        help="wait for the top-level build of a make test started beside this run")
    parser.add_argument("--record", action="store_true", help="write the outcomes into table.tsv")
    parser.add_argument("--record-from", nargs="+", metavar="LOG",
                        help="write the outcomes of earlier runs (results.tsv or saved output) into table.tsv")
    args = parser.parse_args()
    if args.record_from:
        by_id = {row["id"]: row for row in read_table()}
        results = []
        for name in args.record_from:
            with open(name, encoding="utf-8") as handle:
                for text in handle:
                    fields = text.rstrip("\n").split("\t")
                    if len(fields) == 7 and fields[0] in by_id:
                        results.append((by_id[fields[0]], (fields[4], fields[6], float(fields[5]))))
        record(results)
        print(f"recorded {len(results)} outcomes")
        return
    global top_slots, COMPILE_JOBS_WIDE
    top_slots = TopSlots(max(1, args.top_jobs))
    COMPILE_JOBS_WIDE = max(2, args.jobs)
    if args.test_build:
        args.test_build = os.path.abspath(args.test_build)

    rows = read_table()
    waivers = read_waivers()
    owed = read_open()
    proofs = read_proofs()
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        wanted = {f"tb_{unit}" for unit in args.units.split(",")}
        rows = [row for row in rows if parse_test(row["test"])[0] in wanted]
    # A row whose test fails today joins the run when that test passes
    known = known_failing()
    held = [(row, ("held-out", "its test is listed as a known issue", 0.0)) for row in rows
            if listed_name(row["test"]) in known and row["id"] not in proofs]
    rows = [row for row in rows if row not in [item[0] for item in held]]
    os.makedirs(WORK, exist_ok=True)
    started = time.time()

    simulated = [row for row in rows if row["id"] not in proofs]
    builds = sorted({parse_test(row["test"])[0] for row in simulated}, key=lambda top: (top != "tb_top", top))
    built = {top: threading.Event() for top in builds}

    # Baseline: one unchanged build per testbench, then every test on it.
    # The top-level build of make test serves when it was made from this
    # tree, and a baseline built from the same tree is used again.
    base_obj = {top: os.path.join(WORK, f"base_{top}", "obj") for top in builds}
    base_cwd = {top: os.path.join(WORK, f"base_{top}", "src") for top in builds}

    def baseline(top):
        try:
            return baseline_runs(top)
        finally:
            built[top].set()

    def baseline_build(top):
        src = os.path.join(WORK, f"base_{top}", "src")
        obj = os.path.join(WORK, f"base_{top}", "obj")
        base_obj[top] = obj
        base_cwd[top] = src
        if top == "tb_top" and args.test_build and args.wait_test_build:
            wait_for_test_build(args.test_build, started)
        if top == "tb_top" and args.test_build:
            mismatch = test_build_mismatch(args.test_build)
            if not mismatch:
                base_obj[top] = args.test_build
                base_cwd[top] = ROOT
                built[top].set()
                print(f"baseline {top}: the build of make test in {args.test_build}", flush=True)
                return None
            print(f"baseline {top}: the build of make test does not serve, {mismatch}", flush=True)
        if (os.path.exists(os.path.join(obj, f"V{top}")) and os.path.isdir(src) and built_with_these_flags(obj, top)
                and tree_digest(src) == tree_digest(ROOT)):
            print(f"baseline {top}: the build of the same tree is used again", flush=True)
            return None
        # The objects of make test or of an older baseline still serve their
        # unchanged files
        previous = os.path.join(WORK, f"base_{top}", "previous")
        if os.path.exists(previous):
            shutil.rmtree(previous)
        if os.path.exists(os.path.join(obj, f"V{top}")):
            os.rename(obj, previous)
        if top == "tb_top" and args.test_build and os.path.exists(os.path.join(args.test_build, "Vtb_top")):
            previous = args.test_build
        copy_tree(src)
        return build_top(src, previous) if top == "tb_top" else build(src, top, previous)

    def baseline_runs(top):
        failure = baseline_build(top)
        built[top].set()
        tests = sorted({row["test"] for row in simulated if parse_test(row["test"])[0] == top})
        binary = os.path.join(base_obj[top], f"V{top}")
        folder = os.path.join(WORK, f"base_{top}")
        os.makedirs(folder, exist_ok=True)

        def one(index, test):
            return failure or run_test(binary, base_cwd[top], test, os.path.join(folder, f"run_{index}.log"))

        # The top-level tests run at once, since mutant builds wait on them
        with concurrent.futures.ThreadPoolExecutor(max_workers=4 if top == "tb_top" else 1) as runs:
            outcomes = list(runs.map(one, range(len(tests)), tests))
        results = dict(zip(tests, outcomes))
        for test, (outcome, detail) in results.items():
            print(f"baseline {test}: {'passes' if outcome == 'survived' else outcome + ', ' + detail}", flush=True)
        return results

    # A mutant is built once its baseline is, and its test runs only if the
    # test passes on the baseline
    def mutant(row, base):
        # An exception is reported as the row's outcome, which fails the run
        # after every other row has finished
        try:
            return mutant_run(row, base)
        except Exception as error:  # pylint: disable=broad-except
            return row, ("error", f"{type(error).__name__}: {error}"[:160], 0.0)
        finally:
            # A tb_top build takes about 2.5 GB of disk; the logs stay
            for folder in ("obj", "src"):
                shutil.rmtree(os.path.join(WORK, row["id"], folder), ignore_errors=True)

    def mutant_run(row, base):
        if row["id"] in proofs:
            return row, prove(row)
        start = time.time()
        top, _ = parse_test(row["test"])
        built[top].wait()
        if not os.path.exists(os.path.join(base_obj[top], f"V{top}")):
            return row, ("not-run", "the baseline does not build", 0.0)
        src = os.path.join(WORK, row["id"], "src")
        copy_tree(src)
        if not apply(src, row):
            return row, ("line-gone", "old text not found", 0.0)
        failure = build_top(src, base_obj[top]) if top == "tb_top" else build(src, top, base_obj[top])
        if failure:
            return row, (*failure, time.time() - start)
        if base.result()[row["test"]][0] != "survived":
            return row, ("not-run", "test fails unchanged", time.time() - start)
        binary = os.path.join(os.path.dirname(src), "obj", f"V{top}")
        return row, (*run_test(binary, src, row["test"], os.path.join(os.path.dirname(src), "run.log")),
                     time.time() - start)

    # Top-level rows get a pool of their own, where the build slots decide
    # how many build at once, and the unit rows share the remaining cores
    top_rows = [row for row in simulated if parse_test(row["test"])[0] == "tb_top"]
    other_rows = [row for row in rows if row not in top_rows]
    unit_jobs = max(1, args.jobs - args.top_jobs) if top_rows else args.jobs
    with concurrent.futures.ThreadPoolExecutor(max_workers=1 + len(top_rows)) as top_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=unit_jobs) as unit_pool:
        bases = {top: (top_pool if top == "tb_top" else unit_pool).submit(baseline, top) for top in builds}
        futures = [top_pool.submit(mutant, row, bases["tb_top"]) for row in top_rows]
        futures += [unit_pool.submit(mutant, row, bases.get(parse_test(row["test"])[0])) for row in other_rows]
        results = [future.result() for future in futures] + held

    counts = {}
    with open(RESULTS, "w", encoding="utf-8") as handle:
        handle.write("# Written by dv/mutants/run.py\n")
        handle.write("id\tfile\tline\ttest\toutcome\tseconds\tdetail\n")
        for row, (outcome, detail, seconds) in sorted(results, key=lambda item: item[0]["id"]):
            if outcome == "survived" and row["id"] in waivers:
                outcome, detail = "waived", waivers[row["id"]]
            elif outcome == "survived" and row["id"] in owed:
                outcome, detail = "survived-open", owed[row["id"]]
            elif row["id"] in owed:
                print(f"{row['id']} is listed in {os.path.relpath(OPEN, ROOT)} but is now {outcome}: "
                      "take it off the list", flush=True)
            counts[outcome] = counts.get(outcome, 0) + 1
            line = f"{row['id']}\t{row['file']}\t{row['line']}\t{row['test']}\t{outcome}\t{seconds:.0f}\t{detail}"
            handle.write(line + "\n")
            print(line, flush=True)
    if args.record:
        record(results)
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"{len(results)} mutants: {summary}; {time.time() - started:.0f} s")
    if counts.get("no-build") or counts.get("line-gone"):
        print("rows that do not build or whose line is gone leave the table")
    # Only killed, proved and waived rows pass, and survivors listed as known
    # issues in open.tsv, which still owe a test. A row that does not build or
    # whose line is gone must leave the table, so it fails the run as well.
    undecided = sum(count for outcome, count in counts.items()
                    if outcome not in ("killed", "equivalent", "waived", "held-out", "survived-open"))
    sys.exit(1 if undecided else 0)


if __name__ == "__main__":
    main()
