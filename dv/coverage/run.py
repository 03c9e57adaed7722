#!/usr/bin/env python3
# ============================================================================
# run.py
# Builds the testbenches with coverage and runs their tests
# ============================================================================

import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from contextlib import contextmanager
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
from run_tests import generate_area, read_known  # noqa: E402

# ----------------------------------------------------------------------------
# Build options
# ----------------------------------------------------------------------------

# Same default time unit as the simulator of make test. ZERODLY is off
# because testbench delays come from plusargs, and TICKCOUNT because a checker
# samples $past 34 cycles back on purpose. -Wno-fatal keeps any other warning
# in the log without stopping the build.
#
# The testbench tasks carry no_inline_task. Verilator would otherwise copy
# each task into every caller and make the main process of a bench a single
# coroutine of up to 285,000 lines, which the compiler takes minutes on. IMPURE
# is off because those tasks write module variables. The timing analysis still
# finds these writes and wakes the logic that reads them.
VERILATOR_OPTS = [
    "--main", "--exe", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-ZERODLY", "-Wno-TICKCOUNT", "-Wno-IMPURE",
    "--x-assign", "fast", "--x-initial", "unique",
]

# Optimizing the generated C++ at -O1 rather than the default keeps the
# cluster and top-level builds to a few minutes at a small cost in run time.
MAKE_FLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0"

# The unlock and boot testbenches run short cases, so their builds skip the
# optimizer. The other top-level testbenches keep -O1, because top_faults300
# ran for over 20 minutes and top_secrecy six times as long unoptimized.
BENCH_MAKE_FLAGS = {
    "dv/tb/auth/tb.f": "OPT_FAST=-O0 OPT_SLOW=-O0",
    "dv/tb/top/tb_boot.f": "OPT_FAST=-O0 OPT_SLOW=-O0",
}

# Checkers bound into testbenches whose own lists leave them out, so that
# their assertions run and their cover properties are counted
CLUSTER_CHECKERS = ["rtl/chk/ep_chk.f", "rtl/chk/dp_chk.f", "rtl/chk/iso_chk.f",
                    "rtl/chk/common_chk.f", "rtl/chk/snet_chk.f", "rtl/chk/mbist_chk.f"]
EXTRA_CHECKERS = {
    "dv/tb/ring/tb.f": ["rtl/chk/snet_chk.f", "rtl/chk/jlb_ep_link_chk.sv"],
    "dv/tb/cluster/tb.f": CLUSTER_CHECKERS,
    "dv/tb/cluster/tb_scan_en_slow.f": CLUSTER_CHECKERS,
}

# Shipped top. Every RTL coverage point must be listed even where no test
# reaches it. A testbench that compiles the whole shipped list and instances
# the shipped top lists them all in each of its runs, so the shipped top is
# built and run alone without stimulus only when no testbench does.
REFERENCE = ("rtl/top/top.f", "jlb_top")

# Runs of over two minutes in the coverage build, started ahead of the
# others so that they do not end the target alone. The order is kept by hand.
LONG_TESTS = ("top_mem_big", "top_faults300")

# Source that marks a testbench of a whole domain cluster
DOMAIN = "rtl/top/jlb_domain.sv"

# Checkers left out of every build, each with its reason; none at present
DROPPED_CHECKERS = set()


# ----------------------------------------------------------------------------
# Core budget
# ----------------------------------------------------------------------------

class Cores:
    # Builds, case generation and runs share the cores of --jobs. Requests
    # are granted by rank and then in order of arrival, and a request at
    # the head waits for enough free cores, so a large compile is not starved
    # by short runs.

    def __init__(self, count):
        self.count = count
        self.free = count
        self.waiting = []
        self.order = 0
        self.cond = threading.Condition()

    @contextmanager
    def take(self, count, rank=2):
        count = min(count, self.count)
        with self.cond:
            self.order += 1
            ticket = (rank, self.order)
            self.waiting.append(ticket)
            self.cond.wait_for(lambda: min(self.waiting) == ticket and self.free >= count)
            self.waiting.remove(ticket)
            self.free -= count
            self.cond.notify_all()
        try:
            yield
        finally:
            with self.cond:
                self.free += count
                self.cond.notify_all()


# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------

def read_list(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if len(words) >= 3 and words[1] == "cmd":
            tests.append({"name": words[0], "cmd": True})
            continue
        if len(words) < 4:
            sys.exit(f"{path}:{number}: expected <name> <filelist> <top> <seed> [+args]")
        tests.append({
            "name": words[0],
            "filelist": words[1],
            "top": words[2],
            "seed": words[3],
            "args": words[4:],
            "area": str(Path(path).parent.relative_to(ROOT)),
            "cmd": False,
        })
    return tests


def list_files(filelist, seen=None):
    seen = [] if seen is None else seen
    for line in (ROOT / filelist).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if len(words) >= 2 and words[0] in ("-f", "-F"):
            list_files(words[1], seen)
        elif words and (words[0][0] in "+-" or words[0] not in seen):
            seen.extend(words)
    return seen


def run_logged(command, log, timeout=None, cwd=ROOT):
    start = time.time()
    try:
        result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True,
                                errors="replace", timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    Path(log).write_text(output)
    return code, output, time.time() - start


# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------

def generate(area, cases):
    start = time.time()
    ok, _ = generate_area(area, cases, shared=True)
    return area, ok, time.time() - start


def bench_sources(filelist):
    sources = list_files(filelist)
    for item in EXTRA_CHECKERS.get(filelist, []):
        if item.endswith(".f"):
            sources = list_files(item, sources)
        elif item not in sources:
            sources = sources + [item]
    return [name for name in sources if name not in DROPPED_CHECKERS]


def holds_reference(key):
    shipped = {name for name in list_files(REFERENCE[0]) if name[0] not in "+-"}
    sources = [name for name in bench_sources(key[0]) if name[0] not in "+-"]
    if not shipped <= set(sources):
        return False
    # An instance of the top, or a macro that names it for the instance
    instance = re.compile(rf"^\s*(?:{REFERENCE[1]}\s+(#\s*\(.*?\)\s*)?\w+\s*\(|"
                          rf"`define\s+\w+\s+{REFERENCE[1]}\s*$)", re.M | re.S)
    return any(instance.search((ROOT / name).read_text(errors="replace"))
               for name in sources if name not in shipped)


def compile_bench(key, build, cores, jobs, rank):
    filelist, top = key
    # Two lists of one folder can build the same top with other parameters
    folder = build / "obj" / Path(filelist).with_suffix("") / top
    folder.mkdir(parents=True, exist_ok=True)
    sources = bench_sources(filelist)
    start = time.time()

    # Verilation runs on one core and the C++ compile on several, so each
    # step takes its own share of the cores.
    with cores.take(1, rank):
        code, output, _ = run_logged(["verilator"] + VERILATOR_OPTS + sources + [
            "--top-module", top,
            "-Mdir", str(folder),
            "-o", "sim",
        ], folder / "build.log")
    if code == 0:
        make = ["make", "-C", str(folder), "-f", f"V{top}.mk", "-j", str(jobs)]
        compile_output = ""
        with cores.take(jobs, rank):
            code, compile_output = share_runtime(build, folder, top, make)
            if code == 0:
                code, more_output, _ = run_logged(
                    make + BENCH_MAKE_FLAGS.get(filelist, MAKE_FLAGS).split(),
                    folder / "compile.log")
                compile_output += more_output
        (folder / "build.log").write_text(output + compile_output)
    return key, code == 0, time.time() - start, folder / "sim"


# Objects of Verilator's run-time library, compiled once per run
runtime_lock = threading.Lock()
runtime_built = set()


def share_runtime(build, folder, top, make):
    # Every build takes the same options, so the run-time objects of the
    # first build are copied into the others, where make finds them newer
    # than the generated makefile and keeps them.
    classes = (folder / f"V{top}_classes.mk").read_text()
    names = []
    for block in re.findall(r"^VM_GLOBAL_\w+ \+= \\\n((?:[ \t]+\S+ \\\n)*)", classes, re.M):
        names += [line.split()[0] + ".o" for line in block.splitlines()]
    shared = build / "obj" / "runtime"
    shared.mkdir(parents=True, exist_ok=True)
    output = ""
    with runtime_lock:
        missing = [name for name in names if name not in runtime_built]
        if missing:
            code, output, _ = run_logged(make + missing, folder / "runtime.log")
            if code != 0:
                return code, output
            for name in missing:
                shutil.copy(folder / name, shared / name)
                runtime_built.add(name)
    for name in names:
        if name not in missing:
            shutil.copy(shared / name, folder / name)
    return 0, output


def run_test(test, binary, build, cases, timeout):
    folder = build / "runs" / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    if data.exists():
        data.unlink()
    casedir = cases / test["area"]
    command = [str(binary),
               f"+verilator+seed+{test['seed']}",
               f"+verilator+coverage+file+{data}",
               f"+casedir={casedir}"] + test["args"]
    code, output, seconds = run_logged(command, folder / "run.log", timeout)
    lines = output.splitlines()
    passed = (code == 0 and "TEST PASSED" in lines
              and not any(line.startswith("TEST FAILED") for line in lines)
              and data.exists())
    reason = ""
    if not passed:
        # A failed run's data stays out of the merge
        if data.exists():
            data.rename(folder / "coverage_failed.dat")
        failed = [line for line in lines if "TEST FAILED" in line or "rror" in line]
        reason = failed[0] if failed else (lines[-1] if lines else f"exit {code}")
    return test["name"], passed, seconds, reason[:160]


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--reference", action="store_true")
    parser.add_argument("--cases", default="")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    cases = Path(args.cases).resolve() if args.cases else build / "cases"
    cases.mkdir(parents=True, exist_ok=True)
    tests = []
    for path in args.lists:
        tests += read_list(Path(path).resolve())
    skipped = [t["name"] for t in tests if t["cmd"]]
    tests = [t for t in tests if not t["cmd"]]
    failures = 0
    known = read_known(ROOT / "dv" / "known_failing.txt")

    # Case generation, builds and runs overlap; a run starts once its own
    # cases and binary are ready
    areas = sorted({t["area"] for t in tests})
    benches = sorted({(t["filelist"], t["top"]) for t in tests})
    holders = [key for key in benches if holds_reference(key)] if args.reference else []
    if args.reference and not holders:
        benches.append(REFERENCE)
    # The testbenches that hold a whole domain (cluster and top) take longest
    # to build and their runs end the target, so their builds and runs go
    # first and compile on every core. The smaller builds and runs fill the
    # cores left idle.
    large = set(holders) | ({REFERENCE} if REFERENCE in benches else set())
    large |= {key for key in benches if DOMAIN in bench_sources(key[0])}
    benches.sort(key=lambda key: key not in large)
    cores = Cores(args.jobs)
    lock = threading.Lock()
    counts = {"passed": 0, "failed": 0}
    holder_passes = []

    def report(ok, text):
        with lock:
            counts["passed" if ok else "failed"] += 1
            print(text, flush=True)

    def gen_step(area):
        with cores.take(1):
            area, ok, seconds = generate(area, cases)
        if not ok:
            report(False, f"FAIL   generation {area}, see its gen.log")
        return ok

    def build_step(key):
        jobs = args.jobs if key in large else 2
        key, ok, seconds, binary = compile_bench(key, build, cores, jobs,
                                                 1 if key in large else 2)
        with lock:
            print(f"{'BUILD' if ok else 'FAIL '}  {key[0]} {key[1]} {seconds:.1f} s", flush=True)
            if not ok:
                counts["failed"] += 1
        return binary if ok else None

    def reference_step(binary_future):
        binary = binary_future.result()
        if binary is None:
            return
        folder = build / "runs" / "_reference"
        folder.mkdir(parents=True, exist_ok=True)
        data = folder / "coverage.dat"
        with cores.take(1, 1):
            code, _, _ = run_logged([str(binary), f"+verilator+coverage+file+{data}"],
                                    folder / "run.log", 300)
        if code != 0 or not data.exists():
            report(False, "FAIL   reference run without stimulus")

    def test_step(test, gen_future, binary_future):
        binary = binary_future.result()
        if not gen_future.result() or binary is None:
            report(False, f"FAIL   {test['name']:34s} not run")
            return
        rank = 1 if (test["filelist"], test["top"]) in large else 2
        if test["name"] in LONG_TESTS:
            rank = 0
        with cores.take(1, rank):
            name, ok, seconds, reason = run_test(test, binary, build, cases, args.timeout)
        if not ok and name in known:
            with lock:
                print(f"KNOWN  {name:34s} {seconds:7.1f} s  {reason} (listed as a known issue, "
                      "not counted)", flush=True)
            return
        if ok and (test["filelist"], test["top"]) in holders:
            holder_passes.append(name)
        report(ok, f"{'PASS ' if ok else 'FAIL '}  {name:34s} {seconds:7.1f} s  {reason}")

    workers = len(areas) + 2 * len(benches) + len(tests) + 1
    with ThreadPoolExecutor(max_workers=workers) as pool:
        gens = {area: pool.submit(gen_step, area) for area in areas}
        builds = {key: pool.submit(build_step, key) for key in benches}
        steps = [pool.submit(test_step, t, gens[t["area"]], builds[(t["filelist"], t["top"])])
                 for t in tests]
        if REFERENCE in builds:
            steps.append(pool.submit(reference_step, builds[REFERENCE]))
        for future in steps:
            future.result()
    if holders and not holder_passes:
        report(False, "FAIL   no passing run lists the points of the shipped top")
    elif holders:
        print(f"points of the shipped top listed by {len(holder_passes)} runs of "
              f"{', '.join(key[1] for key in holders)}", flush=True)
    passed, failures = counts["passed"], counts["failed"]

    for name in skipped:
        print(f"not a simulation, not run here: {name}")
    print(f"runs: {passed} passed, {failures} failed or not run")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
