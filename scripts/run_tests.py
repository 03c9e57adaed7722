#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Runs the listed simulations and checks in parallel
# ============================================================================

import argparse
import fcntl
import hashlib
import os
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------

def read_list(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if len(words) >= 3 and words[1] == "cmd":
            # A command that names {cases} runs on the generated inputs of
            # its list's area, after they have been generated
            area = None
            if any("{cases}" in word for word in words[2:]):
                area = Path(path).resolve().parent.relative_to(ROOT)
            tests.append({"name": words[0], "cmd": words[2:], "area": area})
            continue
        if len(words) < 4:
            sys.exit(f"{path}:{number}: expected <name> <filelist> <top> <seed> [+args]")
        name, filelist, top, seed = words[:4]
        tests.append({
            "name": name,
            "filelist": filelist,
            "top": top,
            "seed": seed,
            "args": words[4:],
            "area": Path(filelist).parent,
        })
    return tests


def read_known(path):
    known = {}
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


# ----------------------------------------------------------------------------
# Test inputs
# ----------------------------------------------------------------------------

# Generated inputs depend on the models, the plant and the area's own
# generator, never on the RTL, so one generation serves every target
CASE_SOURCES = ["dv/model", "dv/plant"]


def case_digest(area):
    digest = hashlib.sha256()
    files = [path for folder in CASE_SOURCES for path in (ROOT / folder).rglob("*")]
    files += (ROOT / area).glob("gen*")
    for path in sorted(set(files)):
        if path.is_file() and "__pycache__" not in path.parts:
            digest.update(str(path.relative_to(ROOT)).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def generate_area(area, cases, shared=False):
    """Runs the area's gen.sh into its folder. A shared folder keeps a digest of
    the generator's inputs and is reused while the digest holds. A lock keeps
    two targets from generating the same area at once."""
    casedir = cases / area
    casedir.mkdir(parents=True, exist_ok=True)
    script = ROOT / area / "gen.sh"
    if not script.exists():
        return True, ""
    with open(cases / f".{area.replace('/', '_')}.lock", "w") as lock:
        if shared:
            fcntl.flock(lock, fcntl.LOCK_EX)
        marker = casedir / ".inputs"
        digest = case_digest(area)
        if shared and marker.exists() and marker.read_text().strip() == digest:
            return True, "reused"
        marker.unlink(missing_ok=True)
        result = subprocess.run(["bash", str(script), str(casedir)], cwd=ROOT,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace")
        (casedir / "gen.log").write_text(result.stdout)
        if result.returncode != 0:
            return False, str(casedir / "gen.log")
        marker.write_text(digest + "\n")
        return True, "generated"


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

# random_init=SEED:MODULE[,MODULE...] starts the named modules from random
# two-state values drawn with SEED
def random_init_options(word):
    init = os.environ.get("JLB_SIM_RANDOM_INIT_OPT")
    module = os.environ.get("JLB_SIM_RANDOM_MODULE_OPT")
    seed, _, modules = word.partition("=")[2].partition(":")
    if not init or not module or not seed.isdigit() or not modules:
        return None
    options = shlex.split(init.replace("{seed}", seed))
    for name in modules.split(","):
        options += shlex.split(module) + [name]
    return options


def run_one(test, build, timeout):
    folder = build / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    if "cmd" in test:
        command = test["cmd"]
        if test["area"] is not None:
            casedir = str(test["cases"] / str(test["area"]))
            command = [word.replace("{cases}", casedir) for word in command]
    else:
        simulator = shlex.split(os.environ["JLB_SIM"])
        seed_opt = os.environ.get("JLB_SIM_SEED_OPT", "--seed")
        top_opt = os.environ.get("JLB_SIM_TOP_OPT", "--top")
        casedir = test["cases"] / str(test["area"])
        command = simulator + [
            "-f", str(ROOT / test["filelist"]),
            top_opt, test["top"],
            seed_opt, test["seed"],
            f"+casedir={casedir}",
        ]
        for word in test["args"]:
            if word.startswith("random_init="):
                options = random_init_options(word)
                if options is None:
                    (folder / "run.log").write_text(f"cannot expand {word}\n")
                    return test["name"], False, 0.0, f"{word}: random start options not set"
                command += options
            else:
                command.append(word)
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout,
                                text=True, errors="replace")
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    (folder / "run.log").write_text(output)
    lines = output.splitlines()
    if "cmd" in test:
        passed = code == 0
    else:
        passed = code == 0 and "TEST PASSED" in lines and not any(
            line.startswith("TEST FAILED") for line in lines)
    reason = ""
    if not passed:
        failed = [line for line in lines if "TEST FAILED" in line or "rror" in line]
        reason = failed[0] if failed else (lines[-1] if lines else f"exit {code}")
    return test["name"], passed, time.time() - start, reason[:200]


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_failing.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--summary", default="")
    parser.add_argument("--cases", default="")
    parser.add_argument("--shared-cases", default="")
    parser.add_argument("--generate-only", action="store_true")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    tests = [t for path in args.lists for t in read_list(path)]
    if args.only:
        names = set(args.only.split(","))
        tests = [t for t in tests if t["name"] in names]
    known = read_known(args.known)
    shared = bool(args.shared_cases)
    if shared:
        cases = Path(args.shared_cases).resolve()
    else:
        cases = Path(args.cases).resolve() if args.cases else build / "_cases"
    cases.mkdir(parents=True, exist_ok=True)
    for test in tests:
        test["cases"] = cases

    # Case generation, once per area, in the background: tests of other areas
    # start at once and a test of a generated area waits for its cases
    areas = sorted({str(t["area"]) for t in tests if t["area"] is not None})
    scripts = {area: ROOT / area / "gen.sh" for area in areas}
    scripts = {area: script for area, script in scripts.items()
               if script.exists() and (args.generate_only or shared or not args.cases)}

    def generate(area):
        ok, note = generate_area(area, cases, shared)
        if not ok:
            print(f"GENERATION FAILED  {area}: see {note}", flush=True)
        elif note == "reused":
            print(f"cases of {area} reused from {cases}", flush=True)
        return ok

    generator_pool = ThreadPoolExecutor(max_workers=max(1, len(scripts)))
    generated = {area: generator_pool.submit(generate, area) for area in scripts}

    if args.generate_only:
        ok = all(future.result() for future in generated.values())
        generator_pool.shutdown()
        return 0 if ok else 1

    def run_after_generation(test):
        future = generated.get(str(test["area"]))
        if future is not None and not future.result():
            return test["name"], False, 0.0, "case generation failed"
        return run_one(test, build, args.timeout)

    results = []
    ordered = sorted(tests, key=lambda t: str(t["area"]) in generated)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, passed, seconds, reason in pool.map(run_after_generation, ordered):
            results.append((name, passed, seconds, reason))
            state = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
            print(f"{state:5s}  {name:40s} {seconds:7.1f} s  {reason}", flush=True)
    generator_pool.shutdown()

    passed = sum(1 for r in results if r[1])
    known_failures = [r for r in results if not r[1] and r[0] in known]
    failed = sum(1 for r in results if not r[1] and r[0] not in known)
    fixed = [r[0] for r in results if r[1] and r[0] in known]
    for name, _, _, reason in known_failures:
        print(f"known issue, not counted: {name} ({known[name]})")
    for name in fixed:
        print(f"listed as a known issue but passed: {name}")
    if args.summary:
        Path(args.summary).write_text(f"{passed} {failed} {len(known_failures)}\n")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
