#!/usr/bin/env python3
# ============================================================================
# top_gen_hold_drop.py
# Scan-in hold at an abort and fail log drop cases
# ============================================================================

import os
import random
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_model as model  # noqa: E402

# top_gen and top_diag import each other, which works only from top_diag's side
import top_diag  # noqa: E402
import top_gen as gen  # noqa: E402
from top_gen import line  # noqa: E402

NUM_DOMAINS = 4

# One LOC session aborted after some pulses of shift phase 1
HOLD_CHAIN_LEN = 100
HOLD_PHASE = 1
HOLD_PULSES = 20

# Domain 2 is the one whose scan enable needs more than one cycle in the
# slow scan enable build
HOLD_CASES = (("abort_scan_hold", 0), ("abort_scan_hold_slow_se", 2))

# Four failing sessions, one at a time, against the 16-entry register log
DROP_PATTERNS = 16
DROP_MIN_WINDOWS = 12
DROP_CANDIDATES = 300


class HoldDropCase(gen.Case):
    """Case files with the bench's stimulus lines beside them."""

    def __init__(self, name, plant, tables):
        super().__init__(name, plant, tables)
        self.steps = []

    def write(self, directory, program_base=0x1000):
        super().write(directory, program_base)
        with open(os.path.join(directory, f"{self.name}.hold_drop"), "w") as f:
            f.writelines(self.steps)
            f.write(line("end"))


# ============================================================================
# Scan-in hold at an abort
# ============================================================================

def make_hold_case(name, domain, tables, rng):
    plant = gen.ChainPlant(HOLD_CHAIN_LEN)
    case = HoldDropCase(name, plant, tables)
    case.set("plant", 1, HOLD_CHAIN_LEN)
    case.set("trigger", 1)
    cfg = model.SessionCfg(patterns=3, chain_len=HOLD_CHAIN_LEN, divider=1, settle=1,
                           window=1, reseed=1)
    session = case.add(gen.Session(domain, cfg, gen.random_seeds(rng, cfg.num_seeds, True),
                                   np.zeros(gen.NUM_CHAINS, dtype=np.uint8)))
    case.evaluate(session)
    session.verdict = "ABORT"
    session.fail_entries = []
    case.result = "ABORTED"
    case.steps.append(line("scan_hold", [domain, HOLD_PHASE, HOLD_PULSES]))
    return case


# ============================================================================
# Fail log drop
# ============================================================================

def make_drop_case(plant, tables, rng):
    cfg = model.SessionCfg(patterns=DROP_PATTERNS, chain_len=plant.chain_len, window=1,
                           reseed=4, window_reset=True)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    shared = object()
    probe = gen.Case("drop_probe", plant, tables)

    # Faults that fail most windows
    chosen = []
    for fault in plant.sample_faults(rng, DROP_CANDIDATES):
        session = gen.Session(0, cfg, seeds, gen.xprone_mask(), fault=fault, shared=shared)
        windows = top_diag.failing_windows(probe, session)
        if len(windows) >= DROP_MIN_WINDOWS:
            chosen.append((fault, windows))
            if len(chosen) == NUM_DOMAINS:
                break
    if len(chosen) < NUM_DOMAINS:
        raise RuntimeError(f"top_gen_hold_drop: only {len(chosen)} sampled faults fail "
                           f"{DROP_MIN_WINDOWS} windows or more")

    case = HoldDropCase("log_drop_int", plant, tables)
    case.set("plant", 0, plant.chain_len)
    case.set("trigger", 1)
    case.set("budget", 1)
    case.steps.append(line("log_drop"))
    for k, (fault, windows) in enumerate(chosen):
        session = case.add(gen.Session(k, cfg, seeds, gen.xprone_mask(), fault=fault,
                                       shared=shared))
        case.evaluate(session)
        if session.verdict != "FAIL":
            raise RuntimeError("top_gen_hold_drop: a chosen fault does not fail its session")

        # The bench reads this log itself while the program runs
        session.fail_entries = []
        case.steps.append(line("drop_session", [k, k, len(windows)]))
        for window, last, signature in windows:
            case.steps.append(line("drop_window", [k, window, last, signature & 0xFFFF_FFFF,
                                                   signature >> 32]))
    return case


# ============================================================================
# Main
# ============================================================================

def main():
    gen.fix_hash_seed()

    parser = gen.plant_parser("scan-in hold and fail log drop cases")
    parser.add_argument("--seed", type=int, default=41)
    args = parser.parse_args()

    started = time.time()
    tables = model.load_tables(None)
    gate_plant = gen.checked_plant(args, "top_gen_hold_drop")
    rng = random.Random(args.seed)
    cases = [make_hold_case(name, domain, tables, rng) for name, domain in HOLD_CASES]
    cases.append(make_drop_case(gate_plant, tables, rng))
    for case in cases:
        case.write(args.outdir)
        print(f"top_gen_hold_drop: {case.name}: {len(case.sessions)} sessions", flush=True)
    print(f"top_gen_hold_drop: {len(cases)} cases, {time.time() - started:.1f} s")


if __name__ == "__main__":
    main()
