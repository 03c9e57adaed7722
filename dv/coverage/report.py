#!/usr/bin/env python3
# ============================================================================
# report.py
# Line, branch and cover point figures from merged coverage data
# ============================================================================

import argparse
import re
import shlex
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

UNIT_NAMES = {
    "common": "common blocks",
    "snet": "ring host and node",
    "ep": "domain endpoint",
    "dp": "datapath",
    "sched": "scheduler and registers",
    "iso": "isolation control",
    "auth": "unlock",
    "mbist": "memory BIST and repair",
    "top": "top and domain wrapper",
}


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    points = defaultdict(int)
    info = {}
    unparsed = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            unparsed.append(f"{number}: {line[:80]}")
            continue
        body, count = match.groups()
        fields = {}
        for item in body.split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        # One entry per source point, summed over instances
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
               fields.get("t", ""), fields.get("page", "").split("/")[0],
               fields.get("o", ""))
        points[key] += int(count)
        if key not in info:
            lines = parse_lines(fields["S"]) if fields.get("S") else {key[1]}
            info[key] = {"lines": lines, "hier": fields.get("h", "")}
    return points, info, unparsed


# Cover point labels written in the checkers and the testbenches, each
# expected in the data
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(cover\s+property\b.*)?$")
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)


def bench_files(lists):
    # Testbench sources of the coverage builds and the files they include
    sys.path.insert(0, str(ROOT / "dv/coverage"))
    from run import bench_sources, read_list
    names = set()
    for path in lists:
        for test in read_list(Path(path).resolve()):
            if not test["cmd"]:
                names.update(bench_sources(test["filelist"]))
    files = {name for name in names if name.startswith("dv/") and name.endswith(".sv")}
    for name in sorted(files):
        for include in INCLUDE.findall((ROOT / name).read_text(errors="replace")):
            if (ROOT / name).with_name(include).exists():
                files.add(str(Path(name).with_name(include)))
    return files


def declared_covers(benches):
    covers = set()
    sources = {str(path.relative_to(ROOT)) for path in (ROOT / "rtl/chk").glob("*.sv")}
    for name in sorted(sources | benches):
        source = ROOT / name
        text = source.read_text().splitlines()
        for number, line in enumerate(text):
            match = COVER_LABEL.match(line)
            if not match:
                continue
            rest = match.group(2) or (text[number + 1] if number + 1 < len(text) else "")
            if re.match(r"\s*cover\s+property\b", rest):
                covers.add((name, match.group(1)))
    return covers


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def read_exclusions(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        words = shlex.split(text)
        if len(words) < 3:
            sys.exit(f"{path}:{number}: expected <file> <lines or /pattern/> <reason>")
        rules.append({"file": words[0], "spec": words[1],
                      "reason": " ".join(words[2:]), "where": f"{Path(path).name}:{number}"})
    return rules


def excluded_lines(rule):
    source = ROOT / rule["file"]
    if not source.exists():
        return None
    spec = rule["spec"]
    if spec.startswith("function:"):
        name = spec.split(":", 1)[1]
        text = source.read_text().splitlines()
        lines, inside = set(), False
        for number, line in enumerate(text, 1):
            if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", line):
                inside = True
            if inside:
                lines.add(number)
                if re.search(r"\bendfunction\b", line):
                    inside = False
        return lines
    if spec.startswith("/") and spec.endswith("/") and len(spec) > 1:
        pattern = re.compile(spec[1:-1])
        text = source.read_text().splitlines()
        return {n for n, line in enumerate(text, 1) if pattern.search(line)}
    return parse_lines(spec)


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    out = []
    for n in sorted(numbers):
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--details", required=True)
    parser.add_argument("--summary", default="")
    parser.add_argument("--lists", nargs="*", default=[])
    args = parser.parse_args()

    points, info, unparsed = read_points(args.merged)
    rules = read_exclusions(args.exclusions)
    problems = 0
    for line in unparsed:
        print(f"unparsed line in the coverage data: {line}")
        problems += 1

    # Excluded lines per file
    excluded = defaultdict(dict)
    for rule in rules:
        lines = excluded_lines(rule)
        if not lines:
            print(f"exclusion matches nothing: {rule['where']} {rule['file']} {rule['spec']}")
            problems += 1
            continue
        for line in lines:
            excluded[rule["file"]][line] = rule

    # Line and branch points of the RTL, testbenches and checkers left out
    files = defaultdict(lambda: {"lines": defaultdict(bool), "branches": {},
                                 "excluded_lines": set(), "excluded_branches": 0})
    covers = defaultdict(int)
    for key, count in points.items():
        name, line, column, kind, page, comment = key
        if page == "v_user":
            covers[(name, comment)] += count
            continue
        if not name.startswith("rtl/") or name.startswith("rtl/chk/"):
            continue
        record = files[name]
        skip = excluded.get(name, {})
        if kind == "branch" or page == "v_branch":
            if line in skip:
                record["excluded_branches"] += 1
            else:
                record["branches"][(line, column, comment)] = count > 0
        elif line in skip:
            record["excluded_lines"].update(info[key]["lines"])
        else:
            for number in info[key]["lines"]:
                if number in skip:
                    record["excluded_lines"].add(number)
                else:
                    record["lines"][number] |= count > 0

    # Packages and structural files carry no points
    for source in sorted((ROOT / "rtl").rglob("*.sv")):
        name = str(source.relative_to(ROOT))
        if not name.startswith("rtl/chk/") and name not in files:
            print(f"no line or branch points: {name}")

    units = defaultdict(lambda: [0, 0, 0, 0])
    detail = []
    table = []
    for name in sorted(files):
        record = files[name]
        unit = name.split("/")[1]
        lines_hit = sum(record["lines"].values())
        lines_all = len(record["lines"])
        branches_hit = sum(record["branches"].values())
        branches_all = len(record["branches"])
        figures = units[unit]
        figures[0] += lines_hit
        figures[1] += lines_all
        figures[2] += branches_hit
        figures[3] += branches_all
        table.append(f"  {name:38s} {percent(lines_hit, lines_all):6.1f} % "
                     f"{lines_hit:5d}/{lines_all:<5d} {percent(branches_hit, branches_all):6.1f} % "
                     f"{branches_hit:5d}/{branches_all:<5d}")
        source = (ROOT / name).read_text().splitlines()
        missed_lines = sorted(n for n, hit in record["lines"].items() if not hit)
        missed_branches = sorted(k for k, hit in record["branches"].items() if not hit)
        if missed_lines or missed_branches:
            detail.append(f"== {name}")
            for number in missed_lines:
                detail.append(f"  line   {number:5d}  {source[number - 1].strip()[:100]}")
            for number, column, comment in missed_branches:
                detail.append(f"  branch {number:5d}  {comment:8s} "
                              f"{source[number - 1].strip()[:90]}")

    # Unit table
    print("Per file (lines, branches):")
    print("\n".join(table))
    print()
    print(f"  {'unit':8s} {'':26s} {'lines':>16s} {'branches':>17s}")
    passed = failed = 0
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        line_pct = percent(figures[0], figures[1])
        branch_pct = percent(figures[2], figures[3])
        ok = line_pct >= args.target and branch_pct >= args.target
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'}  {unit:8s} {UNIT_NAMES.get(unit, ''):26s} "
              f"{line_pct:6.1f} % {figures[0]:4d}/{figures[1]:<5d}"
              f"{branch_pct:6.1f} % {figures[2]:4d}/{figures[3]:<5d}")
    print(f"      {'total':35s}"
          f"{percent(total[0], total[1]):6.1f} % {total[0]:4d}/{total[1]:<5d}"
          f"{percent(total[2], total[3]):6.1f} % {total[2]:4d}/{total[3]:<5d}")

    # Exclusions applied
    print()
    print(f"Exclusions: {sum(len(r['excluded_lines']) for r in files.values())} lines, "
          f"{sum(r['excluded_branches'] for r in files.values())} branches, "
          f"{len(rules)} entries")

    # Cover points
    print()
    # A cover point is one label of a checker, with the hits of all its
    # instances added. Every label written in a checker must be in the data
    # and hit at least once.
    print("Cover points (hits):")
    declared = declared_covers(bench_files(args.lists))
    missed = 0
    for name, label in sorted(declared | set(covers)):
        if (name, label) not in covers:
            print(f"  ABSENT {'':9s}  {name} {label}")
            missed += 1
        elif not covers[(name, label)]:
            print(f"  MISS   {0:9d}  {name} {label}")
            missed += 1
        else:
            print(f"  hit    {covers[(name, label)]:9d}  {name} {label}")
    if not declared:
        print("  no cover point found in the checkers")
        missed += 1
    hit = len(declared | set(covers)) - missed
    print(f"Cover points: {hit} hit, {missed} missed or absent")
    problems += missed

    Path(args.details).write_text("\n".join(detail) + "\n")
    print()
    print(f"Uncovered lines and branches: {args.details}")
    failed += problems
    if args.summary:
        Path(args.summary).write_text(f"{passed} {failed} 0\n")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
