#!/usr/bin/env python3
# ============================================================================
# check_pnr.py
# Sign-off check of routed layouts
# ============================================================================

import argparse
import mmap
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SECTIONS = ("timing", "electrical", "routing", "drc", "size")
LIMITS = ("slew", "capacitance", "fanout")
NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"
ROOT = Path(__file__).resolve().parent.parent

# One pattern per line kind of signoff.rpt
LINE_KINDS = {
    "slack": re.compile(rf"^(setup|hold)_(wns|tns)_(\w+)\s+(none|{NUMBER})$"),
    "failing": re.compile(r"^(setup|hold)_failing_(\w+)\s+([0-9]+)$"),
    "period": re.compile(rf"^period_(\w+)\s+({NUMBER})$"),
    "latency": re.compile(rf"^latency_(min|max|ref)_(\w+)\s+(missing|{NUMBER})$"),
    "limit_count": re.compile(r"^max_(slew|capacitance|fanout)_violations\s+([0-9]+)$"),
    "limit_slack": re.compile(rf"^max_(slew|capacitance|fanout)_slack\s+(none|{NUMBER})$"),
    "count": re.compile(r"^(nets_routed|nets_unrouted|instances)\s+([0-9]+)$"),
    "drc": re.compile(r"^drc_violations\s+([0-9]+|missing)$"),
    "die": re.compile(rf"^die_um\s+({NUMBER})x({NUMBER})$"),
}


# ----------------------------------------------------------------------------
# Report reading
# ----------------------------------------------------------------------------

def read_report(path):
    values = {}
    sections = []
    errors = []
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        if ended:
            errors.append(f"{path}:{number}: text after end: {line}")
            continue
        if line == "end":
            ended = True
            continue
        if line.startswith("section "):
            sections.append(line.split(None, 1)[1])
            continue
        for kind, pattern in LINE_KINDS.items():
            match = pattern.match(line)
            if match:
                name = line.split()[0]
                if name in values:
                    errors.append(f"{path}:{number}: {name} given twice")
                values[name] = line.split()[1]
                break
        else:
            errors.append(f"{path}:{number}: unparsed line: {line}")
    if not ended:
        errors.append(f"{path}: no end line, the report is cut off")
    for section in SECTIONS:
        if section not in sections:
            errors.append(f"{path}: section {section} missing")
    return values, errors


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

# Clock figures of the minimum port delays: the smallest leaf latency that
# the input minimum assumes and the leaf spread that the output minimum allows
def read_tree_figures(path, kind):
    figures = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            match = re.match(rf"^set\s+(\w+)_{kind}\s+({NUMBER})\s*$", line)
            if match:
                figures[match.group(1)] = float(match.group(2))
    return figures


def check(values, periods, spreads, tree_mins):
    misses = []

    def need(name):
        if name not in values:
            misses.append(f"{name} missing")
            return None
        return values[name]

    for corner in CORNERS:
        for side in ("setup", "hold"):
            worst = need(f"{side}_wns_{corner}")
            total = need(f"{side}_tns_{corner}")
            failing = need(f"{side}_failing_{corner}")
            if worst == "none":
                misses.append(f"{side} at {corner}: no timed path")
            elif worst is not None and float(worst) < 0.0:
                misses.append(f"{side} at {corner}: worst slack {worst} ps")
            if total not in (None, "none") and float(total) < 0.0:
                misses.append(f"{side} at {corner}: total negative slack {total} ps")
            if failing is not None and int(failing) != 0:
                misses.append(f"{side} at {corner}: {failing} failing ends")

    for clock, period in periods.items():
        value = values.get(f"period_{clock}")
        if value is None:
            continue
        if abs(float(value) - period) > 0.05:
            misses.append(f"clock {clock}: period {value} ps, required {period:g} ps")
    if not any(f"period_{clock}" in values for clock in periods):
        misses.append("no required clock is constrained")

    # The output minimum is taken against the reference register, so the
    # latest leaf must lie within the spread that the constraints allow
    for clock in periods:
        if clock not in spreads:
            misses.append(f"clock {clock}: no leaf spread in the constraints")
        for corner in CORNERS:
            early = need(f"latency_min_{clock}_{corner}")
            late = need(f"latency_max_{clock}_{corner}")
            reference = need(f"latency_ref_{clock}_{corner}")
            if "missing" in (early, late, reference):
                misses.append(f"clock {clock} at {corner}: no leaf or reference latency")
                continue
            if None not in (late, reference) and clock in spreads:
                spread = float(late) - float(reference)
                if spread > spreads[clock]:
                    misses.append(f"clock {clock} at {corner}: latest leaf {spread:.1f} ps after "
                                  f"the reference register, the constraints allow "
                                  f"{spreads[clock]:g} ps")
            if early is not None and clock in tree_mins and float(early) < tree_mins[clock]:
                misses.append(f"clock {clock} at {corner}: earliest leaf {early} ps, below the "
                              f"{tree_mins[clock]:g} ps of the input minimum delays")
        if clock not in tree_mins:
            misses.append(f"clock {clock}: no smallest leaf latency in the constraints")

    for limit in LIMITS:
        violations = need(f"max_{limit}_violations")
        slack = need(f"max_{limit}_slack")
        if violations is not None and int(violations) != 0:
            misses.append(f"max {limit}: {violations} violations")
        if slack == "none":
            misses.append(f"max {limit}: no pin has a limit")
        elif slack is not None and float(slack) < 0.0:
            misses.append(f"max {limit}: worst slack {slack}")

    routed = need("nets_routed")
    unrouted = need("nets_unrouted")
    if routed is not None and int(routed) == 0:
        misses.append("no routed net")
    if unrouted is not None and int(unrouted) != 0:
        misses.append(f"{unrouted} nets unrouted")

    drc = need("drc_violations")
    if drc == "missing":
        misses.append("router DRC report missing")
    elif drc is not None and int(drc) != 0:
        misses.append(f"{drc} router DRC violations")

    need("instances")
    need("die_um")
    return misses


# ----------------------------------------------------------------------------
# GDS
# ----------------------------------------------------------------------------

# GDSII record types
HEADER = 0x0002
ENDLIB = 0x0400
STRNAME = 0x0606
ENDSTR = 0x0700
ELEMENTS = (0x0800, 0x0900, 0x0A00, 0x0B00, 0x0C00, 0x2D00)


def top_of(path):
    return path.parent.parent.name if path.parent.name == "base" else path.parent.name


# Walks every record header, so a cut-off stream fails as well as an empty one
def check_gds(path, top):
    figures = {}
    misses = []
    if not path.is_file():
        return figures, [f"GDS {path} missing"]
    size = path.stat().st_size
    figures["gds_bytes"] = size
    if size == 0:
        return figures, [f"GDS {path} is empty"]

    structures = 0
    top_elements = None
    current = None
    ended = False
    with path.open("rb") as stream, mmap.mmap(stream.fileno(), 0, access=mmap.ACCESS_READ) as data:
        position = 0
        first = True
        while position < size:
            if position + 4 > size:
                misses.append(f"GDS {path}: record cut off at byte {position}")
                break
            length = (data[position] << 8) | data[position + 1]
            kind = (data[position + 2] << 8) | data[position + 3]
            if length < 4 or position + length > size:
                misses.append(f"GDS {path}: bad record length {length} at byte {position}")
                break
            if first and kind != HEADER:
                misses.append(f"GDS {path}: no HEADER record, not a GDSII stream")
                break
            first = False
            if kind == STRNAME:
                structures += 1
                current = bytes(data[position + 4:position + length]).rstrip(b"\0").decode("ascii", "replace")
                if current == top:
                    top_elements = 0
            elif kind == ENDSTR:
                current = None
            elif kind in ELEMENTS and current == top:
                top_elements += 1
            elif kind == ENDLIB:
                ended = True
                break
            position += length

    figures["gds_structures"] = structures
    if not ended and not misses:
        misses.append(f"GDS {path}: no ENDLIB record, the stream is cut off")
    if top_elements is None:
        misses.append(f"GDS {path}: no structure named {top}")
    else:
        figures["gds_top_elements"] = top_elements
        if top_elements == 0:
            misses.append(f"GDS {path}: structure {top} is empty")
    return figures, misses


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", nargs="+", type=Path)
    parser.add_argument("--period", action="append", default=[],
                        help="clock=ps, the period that the constraints must keep")
    parser.add_argument("--gds", action="append", default=[], type=Path,
                        help="merged GDS of a top; once given, every top needs one")
    parser.add_argument("--constraints", type=Path, default=ROOT / "syn" / "jlb_top.sdc",
                        help="constraint file that gives the allowed leaf spreads")
    args = parser.parse_args()
    spreads = read_tree_figures(args.constraints, "leaf_spread")
    tree_mins = read_tree_figures(args.constraints, "tree_min")

    periods = {}
    for item in args.period:
        clock, _, value = item.partition("=")
        periods[clock] = float(value)

    streams = {top_of(path): path for path in args.gds}

    failed = False
    for path in args.reports:
        top = top_of(path)
        if not path.is_file():
            print(f"check: {path} missing")
            failed = True
            continue
        values, errors = read_report(path)
        misses = errors + check(values, periods, spreads, tree_mins)
        if streams:
            if top in streams:
                gds_figures, gds_misses = check_gds(streams[top], top)
                values.update(gds_figures)
                misses += gds_misses
            else:
                misses.append("no GDS given")
        figures = " ".join(f"{name}={values[name]}" for name in (
            "setup_wns_WC", "hold_wns_WC", "setup_wns_BC", "hold_wns_BC",
            "max_slew_violations", "max_capacitance_violations", "max_fanout_violations",
            "nets_unrouted", "drc_violations", "instances", "die_um",
            "gds_bytes", "gds_structures", "gds_top_elements") if name in values)
        print(f"check: {top}: {figures}")
        for miss in misses:
            print(f"check: {top}: {miss}")
        if misses:
            failed = True
        print(f"check: {top}: {'FAIL' if misses else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
