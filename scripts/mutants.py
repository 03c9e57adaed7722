#!/usr/bin/env python3
# ============================================================================
# mutants.py
# Draws one-line RTL faults and runs each against its test
# ============================================================================

import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import read_known  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
HEADER = ("# Deliberate test bugs. Each row is applied to a copy of the RTL, never to the\n"
          "# product, and run against the named test, which must fail (a watchdog counts).\n"
          "# id\tunit\tfile\tline\tkind\told\tnew\ttest\n")

# ----------------------------------------------------------------------------
# Fault operators, in a fixed order
# ----------------------------------------------------------------------------

OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("inc-to-dec", r"\+ 1'b1|\+ 1\b", "- 1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[a-z_(])", ""),
    ("drop-invert", r"~(?=[a-z_(])", ""),
    ("xor-to-or", r"(?<![\^~])\^(?![\^~])", "|"),
    ("bitand-to-or", r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|done|busy|idle|start|abort|"
                           r"full|empty|count|_en|_p)\b|_en\b|_p\b|state|valid|ready")

UNIT_DIRS = {
    "snet": "rtl/snet",
    "ep": "rtl/ep",
    "dp": "rtl/dp",
    "sched": "rtl/sched",
    "iso": "rtl/iso",
    "auth": "rtl/auth",
    "common": "rtl/common",
    "mbist": "rtl/mbist",
}

DRAW_SEED = 20261220

SKIP_FILES = {"jlb_pkg.sv", "jlb_tables_pkg.sv", "jlb_snet_pkg.sv", "jlb_sched_pkg.sv",
              "jlb_auth_pkg.sv"}


def changed_lines(revision):
    # Line numbers added or changed since the revision, by file
    result = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=ROOT,
                            stdout=subprocess.PIPE, text=True, check=True)
    changed = {}
    file = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and file:
            start, _, count = re.search(r"\+(\d+)(,(\d+))?", text).groups()
            count = 1 if count is None else int(count)
            changed.setdefault(file, set()).update(range(int(start), int(start) + count))
    return changed


def candidate_lines(units, files=None, changed=None):
    lines = []
    for unit in units:
        for path in sorted((ROOT / UNIT_DIRS[unit]).glob("*.sv")):
            if path.name in SKIP_FILES:
                continue
            name = str(path.relative_to(ROOT))
            if files and name not in files:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if changed is not None and number not in changed.get(name, ()):
                    continue
                code = text.split("//", 1)[0]
                if not code.strip() or re.match(r"\s*(module|input|output|import|localparam|parameter|typedef|`)", code):
                    continue
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    lines.append(f"{unit}\t{path.relative_to(ROOT)}\t{number}\t{kind}")
    return lines


def shuf(lines, count):
    # A seeded byte stream as random source makes the draw repeatable
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(DRAW_SEED).randbytes(1 << 16))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(lines) + "\n", stdout=subprocess.PIPE,
                                text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

def draw(args):
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    changed = changed_lines(args.since) if args.since else None
    candidates = [line for line in candidate_lines(args.units, args.files, changed)
                  if tuple(line.split("\t")[1:3]) not in taken]
    control = [line for line in candidates if line.endswith("\tcontrol")]
    data = [line for line in candidates if line.endswith("\tdata")]
    picked = shuf(control, args.count // 2) + shuf(data, args.count - args.count // 2)
    chooser = random.Random(len(existing))
    rows = []
    # Numbers of rows that left the table are not given again
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    for line in picked:
        unit, file, number, kind = line.split("\t")
        text = (ROOT / file).read_text().splitlines()[int(number) - 1]
        code, _, comment = text.partition("//")
        options = [(name, pattern, new) for name, pattern, new in OPERATORS if re.search(pattern, code)]
        name, pattern, new = chooser.choice(options)
        mutated = re.sub(pattern, new, code, count=1) + (("//" + comment) if comment else "")
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": number,
                     "kind": kind, "old": text.strip(), "new": mutated.strip(),
                     "test": args.test.get(unit, "")})
        next_id += 1
    write_table(existing + rows)
    print(f"{len(rows)} rows added to {TABLE.relative_to(ROOT)}")


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        rows.append(dict(zip(["id", "unit", "file", "line", "kind", "old", "new", "test"], fields)))
    return rows


def write_table(rows):
    with TABLE.open("w") as handle:
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(row[key] for key in
                                   ["id", "unit", "file", "line", "kind", "old", "new", "test"]) + "\n")


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

def apply(row, folder):
    # The drawn line may have moved since the draw, so the nearest line that
    # still holds the old text is mutated
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    drawn = int(row["line"]) - 1
    places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return False
    index = min(places, key=lambda place: abs(place - drawn))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def proved(row, build):
    # A row with an equivalence proof passes only if the proof still holds
    script = ROOT / "dv" / "equiv" / f"{row['id']}.eqy"
    if not script.exists():
        return None
    result = subprocess.run([sys.executable, "dv/equiv/run_equiv.py", "--build",
                             str(build / "equiv"), row["id"]], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return result.returncode == 0


def run_row(row, args, build, waived):
    if row["id"] in waived:
        return True, f"PASS   {row['id']} waived: {waived[row['id']]}"
    proof = proved(row, build / row["id"])
    if proof is not None:
        if proof:
            return True, f"PASS   {row['id']} proved equivalent"
        return False, f"FAIL   {row['id']} equivalence proof did not succeed"
    folder = build / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT, folder, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    if not apply(row, folder):
        return False, f"FAIL   {row['id']} old text no longer in {row['file']}"
    result = subprocess.run([sys.executable, "scripts/run_tests.py", "--build",
                             str(folder / "build"), "--only", row["test"], "--jobs", "1",
                             "--cases", str(args.cases), "--known", "/dev/null"]
                            + args.lists,
                            cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    caught = re.search(r"^(\d+) passed, (\d+) failed", result.stdout, re.M)
    if not caught or int(caught.group(1)) + int(caught.group(2)) != 1:
        return False, f"FAIL   {row['id']} test {row['test']} did not run"
    if int(caught.group(2)) > 0:
        return True, f"PASS   {row['id']} killed by {row['test']}"
    return False, f"FAIL   {row['id']} survived {row['test']} ({row['file']}:{row['line']})"


def run(args):
    rows = [row for row in read_table() if row["unit"] in args.units
            and (not args.ids or row["id"] in args.ids)]
    waived = read_known(ROOT / "dv" / "mutants_waived.txt")
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    args.cases = Path(args.cases).resolve() if args.cases else build / "_cases"

    # Test inputs do not depend on the RTL, so they are generated once, or
    # taken from a shared folder that holds them already
    def generate():
        result = subprocess.run([sys.executable, "scripts/run_tests.py", "--build", str(build),
                                 "--generate-only", "--shared-cases", str(args.cases)]
                                + args.lists, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            print(result.stdout)
            print("FAIL   test input generation", flush=True)
        return result.returncode == 0

    def needs_cases(row):
        return (row["id"] not in waived and
                not (ROOT / "dv" / "equiv" / f"{row['id']}.eqy").exists())

    def run_one(row):
        if needs_cases(row) and not generation.result():
            return False, f"FAIL   {row['id']} not run, no test inputs"
        return run_row(row, args, build, waived)

    known = read_known(ROOT / "dv" / "known_failing.txt")

    # Equivalence proofs take longest and need no test inputs, so they start
    # at once, beside the generation
    killed = survived = 0
    with ThreadPoolExecutor(max_workers=1) as generator, \
            ThreadPoolExecutor(max_workers=args.jobs) as pool:
        generation = generator.submit(generate)
        futures = {row["id"]: pool.submit(run_one, row) for row in sorted(rows, key=needs_cases)}
        for row in rows:
            passed, line = futures[row["id"]].result()
            if passed:
                killed += 1
            elif row["id"] in known:
                line = "KNOWN" + line[4:] + " (listed as a known issue, not counted)"
            else:
                survived += 1
            print(line, flush=True)
    Path(args.summary).parent.mkdir(parents=True, exist_ok=True)
    Path(args.summary).write_text(f"{killed} {survived} 0\n")
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--units", nargs="+", default=list(UNIT_DIRS))
    draw_parser.add_argument("--test", nargs="*", default=[])
    draw_parser.add_argument("--files", nargs="*", default=[])
    draw_parser.add_argument("--since", default="")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="+", default=list(UNIT_DIRS))
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--summary", default="build/mutants/summary")
    run_parser.add_argument("--lists", nargs="+", default=["dv/tests.txt"])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--cases", default="")
    args = parser.parse_args()
    if args.command == "draw":
        args.test = dict(item.split("=", 1) for item in args.test)
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
