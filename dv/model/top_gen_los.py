#!/usr/bin/env python3
# ============================================================================
# top_gen_los.py
# Transition fault campaigns and plant check, LOS and LOC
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
import top_gen_group as group_gen  # noqa: E402
import top_gen_los_dir as los_dir  # noqa: E402

NUM_DOMAINS = 4

# Divider and settle per domain of each campaign. LOC on domains 0 and 3
# has D + S of 1, so its launch edge follows the last shift edge.
LOS_TIMING = ((1, 0), (1, 2), (2, 0), (1, 1))
LOC_TIMING = ((1, 0), (1, 1), (2, 0), (1, 0))

CAMPAIGN_PATTERNS = 16
CAMPAIGN_RESEED = 4

DIAG_PATTERNS = 16
DIAG_SESSIONS = 40
DIAG_GROUPS = 8
DIAG_CANDIDATES = 600

# Failing-window classes of a diagnosis campaign and how many of each, with
# the faults whose log depends on the scan-out bit of V1 taken first
DIAG_QUOTA = (
    ("one", 6),
    ("every", 4),
    ("overflow", 8),
    ("few", 6),
)
DEPENDENT_QUOTA = 12

# Sessions whose seeds are drawn pattern by pattern so that one fault fails
# every window, or more than the fail FIFO holds, because few sampled
# transition faults do either under random patterns.
DIRECTED_EVERY = 3
DIRECTED_OVERFLOW = 3
DIRECTED_TRIES = 48

# Isolation acknowledgement delays, per domain and drawn per session
ISO_DELAYS = (2, 9, 31, 70)
ISO_DELAY_CHOICES = (1, 2, 3, 5, 8, 13, 21, 40, 77, 120)

PLANT_CHECK_PATTERNS = 4

# Runs of the plant check: LOS, divider, settle, direction
PLANT_CHECK_RUNS = (
    (True, 1, 0, 0),
    (True, 2, 1, 1),
    (True, 1, 2, 0),
    (False, 1, 0, 0),
    (False, 1, 0, 1),
    (False, 1, 1, 0),
    (False, 2, 0, 1),
)


def session_cfg(length, patterns, timing, launch_shift, window, reseed, window_reset=False):
    divider, settle = timing
    return model.SessionCfg(patterns=patterns, chain_len=length, divider=divider, settle=settle,
                            window=window, reseed=reseed, window_reset=window_reset,
                            launch_shift=launch_shift)


# ============================================================================
# Transition responses
# ============================================================================

def loaded_and_good(plant, tables, cfg, seeds):
    bits = model.scan_in_bits(tables, cfg, seeds)
    states = np.stack([model.loaded_state(bits[p], cfg.chain_len) for p in range(cfg.patterns)])
    return states, plant.capture(states, launch_shift=cfg.launch_shift)


def windows_of(plant, tables, cfg, seeds, static_mask, states, good, bad):
    goldens = model.run_session(tables, cfg, seeds, static_mask, good)
    snapshots = model.run_session(tables, cfg, seeds, static_mask, bad)
    entries, _, _ = model.fail_log(snapshots, goldens, depth=cfg.patterns, cfg=cfg)
    return entries


def fault_free_v1(plant, states, good, bad, tfault, cfg, init):
    """Responses with the scan-out bit of V1 taken from the fault-free
    capture of the pattern before. Only a pattern after a capture whose f[0]
    bits differ from the fault-free ones can change."""
    responses = bad.copy()
    for p in range(1, cfg.patterns):
        if np.array_equal(bad[p - 1, :, 0], good[p - 1, :, 0]):
            continue
        state = init.copy()
        state[:, 0] = good[p - 1, :, 0]
        responses[p] = plant.transition_capture(states[p:p + 1], tfault, cfg, state,
                                                good[p:p + 1])[0]
    return responses


def scan_out_dependence(plant, tables, cfg, seeds, static_mask, states, good, bad, tfault, init,
                        windows):
    """Which alteration of the scan-out bit of V1 changes the failing windows:
    "init" for f[0] of the state before the session inverted, "previous" for
    the fault-free capture of the pattern before in place of the faulty one."""
    flipped = init.copy()
    flipped[:, 0] ^= 1
    other = plant.transition_capture(states, tfault, cfg, flipped, good)
    kinds = []
    if windows_of(plant, tables, cfg, seeds, static_mask, states, good, other) != windows:
        kinds.append("init")
    other = fault_free_v1(plant, states, good, bad, tfault, cfg, init)
    if windows_of(plant, tables, cfg, seeds, static_mask, states, good, other) != windows:
        kinds.append("previous")
    return kinds


# ============================================================================
# Plant check without the design
# ============================================================================

def word(bits):
    return f"{model.bits_to_int(bits):x}"


def write_plant_check(plant, tables, rng, directory):
    """Loaded patterns, fault-free and faulty responses of a few transition
    faults in both launch modes, each with the plant state before it."""
    runs = []
    sites = list(plant.transition_sites)
    for k, (launch_shift, divider, settle, direction) in enumerate(PLANT_CHECK_RUNS):
        cfg = session_cfg(plant.chain_len, PLANT_CHECK_PATTERNS, (divider, settle), launch_shift,
                          1, 1)
        states = np.array([[[rng.getrandbits(1) for _ in range(plant.chain_len)]
                            for _ in range(gen.NUM_CHAINS)]
                           for _ in range(PLANT_CHECK_PATTERNS)], dtype=np.uint8)
        good = plant.capture(states, launch_shift=launch_shift)
        init = gen.random_init(rng, plant.chain_len)

        # A fault that the rule sharpens: LOS responses that depend on the
        # scan-out bit of V1, LOC responses that change when D + S moves
        # from 1 to 2 or back
        chosen = None
        for net in rng.sample(sites, len(sites)):
            tfault = (net, direction)
            bad = plant.transition_capture(states, tfault, cfg, init, good)
            if np.array_equal(bad, good) or plant.shift_exposed(net):
                continue
            if launch_shift:
                flipped = init.copy()
                flipped[:, 0] ^= 1
                other = plant.transition_capture(states, tfault, cfg, flipped, good)
            else:
                timing = (1, 1) if divider + settle == 1 else (1, 0)
                other_cfg = session_cfg(plant.chain_len, PLANT_CHECK_PATTERNS, timing, False, 1, 1)
                other = plant.transition_capture(states, tfault, other_cfg, init, good)
            if not np.array_equal(other, bad):
                chosen = (tfault, bad)
                break
        if chosen is None:
            raise RuntimeError(f"top_gen_los: no transition fault for plant check run {k}")
        runs.append((cfg, states, good, init, chosen))

    with open(os.path.join(directory, "plant_tdf_check.txt"), "w") as f:
        f.write(f"{len(runs)}\n")
        for k, (cfg, states, good, init, (tfault, bad)) in enumerate(runs):
            f.write(f"{int(cfg.launch_shift)} {cfg.divider} {cfg.settle} {cfg.patterns} "
                    f"{tfault[0]:x} {tfault[1]:x}\n")
            for p in range(cfg.patterns):
                for data in (states, good, bad):
                    f.write("\n".join(word(data[p, c]) for c in range(gen.NUM_CHAINS)) + "\n")
            gen.write_init(os.path.join(directory, f"plant_tdf_init{k}.hex"), init)
            print(f"top_gen_los: plant check run {k}: "
                  f"{'LOS' if cfg.launch_shift else 'LOC'} D={cfg.divider} S={cfg.settle} "
                  f"net {plant.net_names[tfault[0]]} direction {tfault[1]}", flush=True)


# ============================================================================
# Verdict campaigns
# ============================================================================

def campaign_case(name, plant, tables, rng, count, launch_shift, timing):
    """count sampled transition faults, half of each direction, spread over
    the domains, each session with a plant state of its own."""
    length = plant.chain_len
    case = los_dir.LosCase(name, plant, tables)
    case.set("plant", 0, length)
    case.set("trigger", 1)
    case.set("budget", 16)
    case.set("latency", 0, 8)
    case.set("agreement", 99)
    case.set("stall_limit", 1000)
    case.set("watchdog", 4_000_000)
    for d, delay in enumerate(ISO_DELAYS):
        case.set("iso_delay", d, delay)

    configs = []
    for d in range(NUM_DOMAINS):
        cfg = session_cfg(length, CAMPAIGN_PATTERNS, timing[d], launch_shift, CAMPAIGN_PATTERNS,
                          CAMPAIGN_RESEED)
        configs.append((cfg, gen.random_seeds(rng, cfg.num_seeds), object()))
    for k, tfault in enumerate(plant.sample_transition_faults(rng, count)):
        d = k % NUM_DOMAINS
        cfg, seeds, shared = configs[d]
        case.add(gen.Session(d, cfg, seeds, gen.xprone_mask(), shared=shared, tfault=tfault,
                             init=gen.random_init(rng, length)))
    return case


# ============================================================================
# Diagnosis campaigns
# ============================================================================

def window_class(count, patterns):
    return top_diag.window_class(count, patterns)


def diag_candidates(plant, tables, cfg, seeds, rng, wanted):
    """Failing transition faults with their failing windows, sorted into the
    window classes, and those whose windows depend on the scan-out bit of V1."""
    states, good = loaded_and_good(plant, tables, cfg, seeds)
    static_mask = gen.xprone_mask()
    classes = {name: [] for name, _ in DIAG_QUOTA}
    dependent = []
    tried = 0
    for tfault in plant.sample_transition_faults(rng, DIAG_CANDIDATES):
        tried += 1
        init = gen.random_init(rng, plant.chain_len)
        bad = plant.transition_capture(states, tfault, cfg, init, good)
        windows = windows_of(plant, tables, cfg, seeds, static_mask, states, good, bad)
        if not windows:
            continue
        kinds = scan_out_dependence(plant, tables, cfg, seeds, static_mask, states, good, bad,
                                    tfault, init, windows)
        item = (tfault, init, windows, kinds)
        if kinds:
            dependent.append(item)
        classes[window_class(len(windows), cfg.patterns)].append(item)
        # Every and overflow sessions are directed, from the spare faults
        full = all(len(classes[name]) >= quota for name, quota in DIAG_QUOTA
                   if name in ("one", "few"))
        if full and len(dependent) >= DEPENDENT_QUOTA and \
                sum(len(v) for v in classes.values()) >= wanted + 24:
            break
    counts = {name: len(found) for name, found in classes.items()}
    print(f"top_gen_los: {tried} candidates, failing-window classes {counts}, "
          f"{len(dependent)} depending on the scan-out bit of V1", flush=True)
    return classes, dependent


def pick_diag(classes, dependent, wanted, rng):
    chosen = []
    seen = set()

    def take(item):
        if id(item) not in seen and len(chosen) < wanted:
            seen.add(id(item))
            chosen.append(item)

    for item in dependent[:DEPENDENT_QUOTA]:
        take(item)
    for name, quota in DIAG_QUOTA:
        have = sum(1 for item in chosen if window_class(len(item[2]), DIAG_PATTERNS) == name)
        for item in classes[name]:
            if have >= quota:
                break
            if id(item) not in seen:
                take(item)
                have += 1
    for name, _ in DIAG_QUOTA:
        for item in classes[name]:
            take(item)
    rng.shuffle(chosen)
    return chosen


def write_diag_table(case, directory):
    with open(os.path.join(directory, f"{case.name}.diag"), "w") as f:
        for k, s in enumerate(case.sessions):
            net, direction = s.tfault
            name = f"u_plant{s.domain}.{case.plant.net_names[net]}"
            f.write(line("session", [k, s.domain, len(s.windows), net, direction], name))
            for window, last, signature in s.windows:
                f.write(line("window", [k, window, last, signature & 0xFFFF_FFFF,
                                        signature >> 32]))
        f.write(line("end"))


class LosDiagCase(los_dir.LosCase):
    """Diagnosis case of transition faults: fail logs read while it runs."""

    def write(self, directory, program_base=0x1000):
        super().write(directory, program_base)
        write_diag_table(self, directory)


class LosDiagGroupCase(los_dir.LosGroupCase):
    """Group diagnosis case. The group writer knows no transition fault, so
    the tfault and init lines are added to its settings here."""

    def write(self, directory, program_base=0x1000):
        super().write(directory, program_base)
        gen.insert_lines(os.path.join(directory, f"{self.name}.cfg"),
                         [line(key, values, label) for key, values, label in
                          gen.plant_lines(self.name, self.plant, self.sessions, directory)])
        write_diag_table(self, directory)


def diag_cfg(length, reseed=4):
    return session_cfg(length, DIAG_PATTERNS, (1, 0), True, 1, reseed, window_reset=True)


def directed_seeds(plant, tables, cfg, tfault, init, failing, rng):
    """Seeds of a session reseeded every pattern, drawn pattern by pattern
    until pattern p fails exactly when p is in failing, or None."""
    observed = (1 - gen.xprone_mask())[:, None]
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    previous = init.copy()
    for p in range(cfg.patterns):
        for _ in range(DIRECTED_TRIES):
            bits = model.scan_in_bits(tables, cfg, seeds)
            state = model.loaded_state(bits[p], cfg.chain_len)[None]
            good = plant.capture(state, launch_shift=cfg.launch_shift)
            bad = plant.transition_capture(state, tfault, cfg, previous, good)
            if bool(np.any((bad[0] ^ good[0]) & observed)) == (p in failing):
                break
            seeds[p] = gen.random_seeds(rng, 1)[0]
        else:
            return None
        previous = previous.copy()
        previous[:, 0] = bad[0, :, 0]
    return seeds


def directed_items(plant, tables, classes, rng, every, overflow):
    """(cfg, seeds, item) of sessions in the every and overflow classes, from
    the faults that fail the most windows under random patterns."""
    cfg = diag_cfg(plant.chain_len, reseed=1)
    pool = sorted((item for found in classes.values() for item in found),
                  key=lambda item: -len(item[2]))
    wanted = [("every", set(range(cfg.patterns)))] * every
    for _ in range(overflow):
        count = rng.randrange(model.FAIL_FIFO_DEPTH + 2, cfg.patterns - 1)
        wanted.append(("overflow", set(rng.sample(range(cfg.patterns), count))))
    made = []
    for name, failing in wanted:
        while pool:
            tfault, init, _, _ = pool.pop(0)
            seeds = directed_seeds(plant, tables, cfg, tfault, init, failing, rng)
            if seeds is None:
                continue
            states, good = loaded_and_good(plant, tables, cfg, seeds)
            bad = plant.transition_capture(states, tfault, cfg, init, good)
            windows = windows_of(plant, tables, cfg, seeds, gen.xprone_mask(), states, good, bad)
            if window_class(len(windows), cfg.patterns) != name:
                continue
            kinds = scan_out_dependence(plant, tables, cfg, seeds, gen.xprone_mask(), states,
                                        good, bad, tfault, init, windows)
            made.append((cfg, seeds, (tfault, init, windows, kinds)))
            break
        else:
            raise RuntimeError(f"top_gen_los: no fault could be directed into class {name}")
    return made


def failing_under(plant, tables, cfg, seeds, rng, count):
    """Of 3 * count sampled transition faults that fail a window under the
    seeds, the count that fail the most windows."""
    states, good = loaded_and_good(plant, tables, cfg, seeds)
    found = []
    for tfault in plant.sample_transition_faults(rng, DIAG_CANDIDATES):
        init = gen.random_init(rng, plant.chain_len)
        bad = plant.transition_capture(states, tfault, cfg, init, good)
        windows = windows_of(plant, tables, cfg, seeds, gen.xprone_mask(), states, good, bad)
        if windows:
            kinds = scan_out_dependence(plant, tables, cfg, seeds, gen.xprone_mask(), states,
                                        good, bad, tfault, init, windows)
            found.append((tfault, init, windows, kinds))
            if len(found) == 3 * count:
                found.sort(key=lambda item: -len(item[2]))
                return found[:count]
    raise RuntimeError("top_gen_los: too few faults fail under directed seeds")


def check_diag(case):
    for s in case.sessions:
        if s.verdict != "FAIL" or [e[:2] for e in s.fail_entries] != \
                [w[:2] for w in s.windows[:model.FAIL_FIFO_DEPTH]]:
            raise RuntimeError(f"top_gen_los: {case.name}: a chosen fault does not fail as "
                               "its windows say")

        # The testbench reads the fail log itself while the program runs
        s.fail_entries = []


def make_diag_case(plant, tables, rng):
    cfg = diag_cfg(plant.chain_len)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    classes, dependent = diag_candidates(plant, tables, cfg, seeds, rng, DIAG_SESSIONS)
    directed = directed_items(plant, tables, classes, rng, DIRECTED_EVERY, DIRECTED_OVERFLOW)
    used = {id(item[2][0]) for item in directed}
    for name in classes:
        classes[name] = [item for item in classes[name] if id(item[0]) not in used]
    dependent = [item for item in dependent if id(item[0]) not in used]
    chosen = [(cfg, seeds, item) for item in
              pick_diag(classes, dependent, DIAG_SESSIONS - len(directed), rng)]
    chosen += directed
    rng.shuffle(chosen)

    case = LosDiagCase("los_diag", plant, tables)
    case.set("plant", 0, plant.chain_len)
    case.set("trigger", 1)
    case.set("budget", 1)
    for d, delay in enumerate(ISO_DELAYS):
        case.set("iso_delay", d, delay)
    shared = object()
    per_domain = [0] * NUM_DOMAINS
    for k, (session_cfg_of, session_seeds, (tfault, init, windows, kinds)) in enumerate(chosen):
        d = k % NUM_DOMAINS
        session = case.add(gen.Session(d, session_cfg_of, session_seeds, gen.xprone_mask(),
                                       shared=shared if session_seeds is seeds else None,
                                       tfault=tfault, init=init))
        session.windows = windows
        session.kinds = kinds
        case.set("iso_delay_session", d, per_domain[d], rng.choice(ISO_DELAY_CHOICES))
        per_domain[d] += 1
    for session in case.sessions:
        case.evaluate(session)
    check_diag(case)
    report_diag(case)
    return case


def make_diag_group_case(plant, tables, rng):
    cfg = diag_cfg(plant.chain_len)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    classes, dependent = diag_candidates(plant, tables, cfg, seeds, rng,
                                         DIAG_GROUPS * NUM_DOMAINS)
    directed = directed_items(plant, tables, classes, rng, 2, 1)
    used = {id(item[2][0]) for item in directed}
    for name in classes:
        classes[name] = [item for item in classes[name] if id(item[0]) not in used]
    dependent = [item for item in dependent if id(item[0]) not in used]
    random_groups = DIAG_GROUPS - len(directed)
    chosen = pick_diag(classes, dependent, random_groups * NUM_DOMAINS, rng)
    if len(chosen) < random_groups * NUM_DOMAINS:
        raise RuntimeError("top_gen_los: too few failing faults for the group diagnosis case")

    # Groups of random patterns, then each directed fault on one member of a
    # group of its own seeds, beside faults that fail under them
    plans = [(cfg, seeds, chosen[NUM_DOMAINS * g:NUM_DOMAINS * (g + 1)])
             for g in range(random_groups)]
    for k, (directed_cfg, directed_seeds_of, item) in enumerate(directed):
        others = failing_under(plant, tables, directed_cfg, directed_seeds_of, rng,
                               NUM_DOMAINS - 1)
        member = (k + 1) % NUM_DOMAINS
        plans.append((directed_cfg, directed_seeds_of, others[:member] + [item] + others[member:]))

    case = LosDiagGroupCase("los_diag_group", plant, tables)
    case.set("plant", 0, plant.chain_len)
    case.set("trigger", 1)
    case.set("budget", 16)
    for d, delay in enumerate((3, 41, 12, 77)):
        case.gset("group_iso_delay", d, delay)
    for group_cfg, group_seeds, items in plans:
        group = case.group(group_gen.Group(0b1111, group_cfg, group_seeds, gen.xprone_mask()))
        for session, (tfault, init, windows, kinds) in zip(group.sessions, items):
            session.tfault = tfault
            session.init = init
            session.windows = windows
            session.kinds = kinds
    case.evaluate_all()
    check_diag(case)
    report_diag(case)
    return case


def report_diag(case):
    kinds = {"init": 0, "previous": 0}
    for s in case.sessions:
        for kind in s.kinds:
            kinds[kind] += 1
    classes = {}
    for s in case.sessions:
        name = window_class(len(s.windows), s.cfg.patterns)
        classes[name] = classes.get(name, 0) + 1
    print(f"top_gen_los: {case.name}: {len(case.sessions)} sessions, classes {classes}, "
          f"scan-out bit of V1 changes the log for {kinds['init']} by the state before the "
          f"session and {kinds['previous']} by the faulty capture before", flush=True)


# ============================================================================
# Main
# ============================================================================

def main():
    gen.fix_hash_seed()

    parser = gen.plant_parser("transition fault cases")
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()

    tables = model.load_tables(None)
    plant = gen.checked_plant(args, "top_gen_los")

    write_plant_check(plant, tables, random.Random(args.seed), args.outdir)

    cases = []
    for name, count, launch_shift, timing, seed in (
            ("los_tfaults300", 300, True, LOS_TIMING, args.seed + 1),
            ("loc_tfaults100", 100, False, LOC_TIMING, args.seed + 2)):
        started = time.time()
        case = campaign_case(name, plant, tables, random.Random(seed), count, launch_shift,
                             timing)
        for session in case.sessions:
            case.evaluate(session)
        detected = sum(s.detected for s in case.sessions)
        print(f"top_gen_los: {name}: {len(case.sessions)} sessions, {detected} detected, "
              f"{time.time() - started:.1f} s", flush=True)
        cases.append(case)

    cases.append(make_diag_case(plant, tables, random.Random(args.seed + 3)))
    cases.append(make_diag_group_case(plant, tables, random.Random(args.seed + 4)))
    for case in cases:
        case.write(args.outdir)
    print(f"top_gen_los: {len(cases)} cases, {len(plant.transition_sites)} transition sites")


if __name__ == "__main__":
    main()
