#!/usr/bin/env python3
# ============================================================================
# top_gen_poll_power.py
# Status poll timing and group power drop cases
# ============================================================================

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_model as model  # noqa: E402

# top_gen and top_diag import each other, which works only from top_diag's side
import top_diag  # noqa: E402,F401
from top_gen_group_err import GroupCase  # noqa: E402
import top_gen as gen  # noqa: E402

NUM_DOMAINS = 4

# STATUS_TIMEOUT range of the sweep
TIMEOUT_LOW = 2
TIMEOUT_HIGH = 80

# Timeouts near the START round trip, where a tagged word can arrive before
# the START completion and the poll, so they are run on every domain
CLOSE_LOW = 14
CLOSE_HIGH = 40

# Drops of one member's power after GROUP_STATUS shows SETUP. Two in three
# fall late in the range, where the configuration and mask GWRITEs pass.
DROP_DELAY_HIGH = 40
DROP_DELAY_LATE = 20
DROP_CYCLES_HIGH = 30
DROP_GROUPS = ([0, 1], [2, 3], [1, 3], [0, 2], [0, 1, 2], [1, 2, 3], [0, 2, 3], [0, 1, 3],
               [0, 1, 2, 3])
DROP_RUNS = 54


# ============================================================================
# Status poll sweep
# ============================================================================

def poll_sweep(plant, tables, rng):
    """Programs of two to four fault-free sessions on one domain, each run
    with its own STATUS_TIMEOUT. Every timeout of the range is used once on
    a rotating domain, and those near the START round trip once on each
    domain."""
    case = GroupCase("poll_quiet_sweep", plant, tables, rng)
    runs = [(timeout, timeout % NUM_DOMAINS)
            for timeout in range(TIMEOUT_LOW, TIMEOUT_HIGH + 1)]
    runs += [(timeout, domain) for timeout in range(CLOSE_LOW, CLOSE_HIGH + 1)
             for domain in range(NUM_DOMAINS) if domain != timeout % NUM_DOMAINS]
    rng.shuffle(runs)
    for program, (timeout, domain) in enumerate(runs):
        if program != 0:
            case.next_program()
        case.set("quiet_program", program, timeout)
        for _ in range(rng.randint(2, 4)):
            case.single(domain, rng.randint(3, 8), rng.randint(1, 4), rng.randint(1, 2))
    return case


# ============================================================================
# Group power drops
# ============================================================================

def power_drop(plant, tables, rng):
    """Group LOGIC sessions of two to four members, each with one member
    powered down for a while after GROUP_STATUS shows SETUP, the highest
    member in every other run. A session of a domain outside the group runs
    beside it, and the next program runs the same descriptors without the
    drop. Every session of the case has one shape, so that the domain
    monitors need not know which sessions were isolated."""
    case = GroupCase("group_power_drop", plant, tables, rng)
    shape = (6, 2, 2)
    for run in range(DROP_RUNS):
        members = DROP_GROUPS[run % len(DROP_GROUPS)]
        others = [d for d in range(NUM_DOMAINS) if d not in members]
        lower = members[:-1]
        dropped = members[-1] if run % 2 == 0 else lower[rng.randrange(len(lower))]
        delay = rng.randint(0 if run % 3 == 0 else DROP_DELAY_LATE, DROP_DELAY_HIGH)
        cycles = rng.randint(1, DROP_CYCLES_HIGH)
        beside = others[rng.randrange(len(others))] if others else None

        for clean in (False, True):
            if run != 0 or clean:
                case.next_program()
            if beside is not None:
                case.single(beside, *shape)
            item = case.group(members, *shape)
            if not clean:
                # A member still in the group lost power, so the group ends
                # with ERROR for every member
                item.verdicts = {d: "ERROR" for d in members}
                case.set("power_drop", len(case.programs) - 1, dropped, delay, cycles)
    return case


def make_cases(seed):
    rng = random.Random(seed)
    tables = model.load_tables(None)
    plant = gen.ChainPlant(8)
    cases = [poll_sweep(plant, tables, rng), power_drop(plant, tables, rng)]
    for case in cases:
        case.evaluate_all()
    return cases


def main():
    parser = argparse.ArgumentParser(description="status poll and group power drop cases")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=23)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    cases = make_cases(args.seed)
    for case in cases:
        case.write(args.outdir)
        print(f"top_gen_poll_power: {case.name}: {len(case.programs)} programs, "
              f"{len(case.sessions)} sessions")


if __name__ == "__main__":
    main()
