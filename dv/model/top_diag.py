# ============================================================================
# top_diag.py
# Diagnosis, unlock and key secrecy cases for the top level
# ============================================================================

import os
import time

import numpy as np

import jlb_model as model
import jlb_present as present
import top_gen

NUM_DOMAINS = 4
DIAG_PATTERNS = 16
DIAG_SESSIONS = 40
TRNG_WORDS = 64

# Failing-window classes of the diagnosis campaign and how many of each
DIAG_QUOTA = (
    ("one", 8),
    ("every", 8),
    ("overflow", 12),
    ("few", 12),
)


def line(key, values, label="-"):
    fields = list(values) + [0] * (top_gen.NUM_FIELDS - len(values))
    return f"{key} " + " ".join(f"{int(v):x}" for v in fields) + f" {label}\n"


# ============================================================================
# Unlock tables
# ============================================================================

def write_auth_table(path, keys, rng):
    """Device keys, TRNG words and the PRESENT-80 response of each word under each key."""
    with open(path, "w") as f:
        f.write(line("key", list(keys)))
        for _ in range(TRNG_WORDS):
            word = rng.getrandbits(64)
            responses = [present.encrypt(key, word) for key in keys]
            wrong = responses[0] ^ 1
            while wrong in responses:
                wrong ^= 2
            padded = responses + [0] * (2 - len(responses))
            f.write(line("word", [word] + padded + [wrong]))


def write_cases(cases, directory, rng):
    """Case files, with an unlock table for every case that asks for one."""
    for case in cases:
        case.write(directory)
        if any(key == "unlock_table" for key, _, _ in case.settings):
            write_auth_table(os.path.join(directory, f"{case.name}.auth"),
                             [rng.getrandbits(80)], rng)


# ============================================================================
# Diagnosis campaign
# ============================================================================

def failing_windows(case, session):
    """Every failing window of a faulty session, without the fail FIFO's limit."""
    cfg = session.cfg
    states, good = case._good(session)
    goldens = model.run_session(case.tables, cfg, session.seeds, session.static_mask, good)
    bad = case.plant.capture(states, session.fault)
    snapshots = model.run_session(case.tables, cfg, session.seeds, session.static_mask, bad)
    entries, _, _ = model.fail_log(snapshots, goldens, depth=cfg.patterns, cfg=cfg)
    return entries


def window_class(count, patterns):
    if count == 1:
        return "one"
    if count == patterns:
        return "every"
    if count > model.FAIL_FIFO_DEPTH:
        return "overflow"
    return "few"


class DiagCase(top_gen.Case):
    """Fail log contents per session, beside the usual case files."""

    def write(self, directory, program_base=0x1000):
        super().write(directory, program_base)
        with open(os.path.join(directory, f"{self.name}.diag"), "w") as f:
            for k, s in enumerate(self.sessions):
                net, value = s.fault
                name = f"u_plant{s.domain}.{self.plant.net_names[net]}"
                f.write(line("session", [k, s.domain, len(s.windows), net, value], name))
                for window, last, signature in s.windows:
                    f.write(line("window", [k, window, last, signature & 0xFFFF_FFFF,
                                            signature >> 32]))
            f.write(line("end", []))


def make_diag_case(gate_plant, tables, faults, rng):
    started = time.time()
    cfg = model.SessionCfg(patterns=DIAG_PATTERNS, chain_len=gate_plant.chain_len, window=1,
                           reseed=4, window_reset=True)
    seeds = top_gen.random_seeds(rng, cfg.num_seeds)
    shared = object()
    probe = top_gen.Case("diag_probe", gate_plant, tables)

    # Every sampled fault once, sorted into its class
    classes = {name: [] for name, _ in DIAG_QUOTA}
    for fault in faults:
        session = top_gen.Session(0, cfg, seeds, top_gen.xprone_mask(), fault=fault,
                                  shared=shared)
        windows = failing_windows(probe, session)
        if windows:
            classes[window_class(len(windows), cfg.patterns)].append((fault, windows))
    counts = {name: len(found) for name, found in classes.items()}
    print(f"top_diag: failing-window classes of {len(faults)} faults: {counts}", flush=True)
    for name in ("one", "every", "overflow"):
        if not classes[name]:
            raise RuntimeError(f"top_diag: no sampled fault in class {name}")

    chosen = []
    for name, quota in DIAG_QUOTA:
        chosen += classes[name][:quota]
    spare = [item for name, _ in DIAG_QUOTA for item in classes[name][dict(DIAG_QUOTA)[name]:]]
    chosen += spare[:DIAG_SESSIONS - len(chosen)]
    rng.shuffle(chosen)

    # One session at a time, rotating over the domains
    case = DiagCase("diag_faults", gate_plant, tables)
    case.set("plant", 0, gate_plant.chain_len)
    case.set("trigger", 1)
    case.set("budget", 1)
    for k, (fault, windows) in enumerate(chosen):
        session = case.add(top_gen.Session(k % NUM_DOMAINS, cfg, seeds, top_gen.xprone_mask(),
                                           fault=fault, shared=shared))
        session.windows = windows
    for session in case.sessions:
        case.evaluate(session)
        if session.verdict != "FAIL":
            raise RuntimeError("top_diag: a chosen fault does not fail its session")

        # The testbench reads this fail log itself while the program runs
        session.fail_entries = []
    print(f"top_diag: {case.name}: {len(case.sessions)} sessions, {time.time() - started:.1f} s",
          flush=True)
    return case


# ============================================================================
# Key secrecy program
# ============================================================================

def make_secrecy_case(chain_plant, tables, rng):
    case = top_gen.Case("secrecy", chain_plant, tables)
    case.set("plant", 1, chain_plant.chain_len)
    case.set("trigger", 1)
    case.set("budget", 16)
    for domain, patterns in ((0, 6), (2, 4), (1, 4)):
        cfg = model.SessionCfg(patterns=patterns, chain_len=chain_plant.chain_len, window=2,
                               reseed=2)
        case.add(top_gen.Session(domain, cfg, top_gen.random_seeds(rng, cfg.num_seeds, True),
                                 np.zeros(model.NUM_CHAINS, dtype=np.uint8)))
    for session in case.sessions:
        case.evaluate(session)
    return case


# ============================================================================
# Entry
# ============================================================================

def make_cases(gate_plant, chain_plant, tables, cases, directory, rng):
    """New cases, and the unlock tables of the cases that unlock over JTAG."""
    for case in cases:
        if any(key in ("auth", "unlock_table") for key, _, _ in case.settings):
            write_auth_table(os.path.join(directory, f"{case.name}.auth"),
                             [rng.getrandbits(80)], rng)

    sample = next(case for case in cases if case.name == "faults300")
    faults = [session.fault for session in sample.sessions]
    new_cases = [make_diag_case(gate_plant, tables, faults, rng),
                 make_secrecy_case(chain_plant, tables, rng)]
    keys = [rng.getrandbits(80), rng.getrandbits(80)]
    write_auth_table(os.path.join(directory, "secrecy.auth"), keys, rng)

    # The unlock pulse case draws its table last, so the draws above keep
    # their values
    for case in cases:
        if any(key == "unlock_pulse" for key, _, _ in case.settings):
            write_auth_table(os.path.join(directory, f"{case.name}.auth"),
                             [rng.getrandbits(80)], rng)
    return new_cases
