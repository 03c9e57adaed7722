#!/usr/bin/env python3
# ============================================================================
# top_gen_chain.py
# Failing-chain capture cases for the top-level bench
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
import top_gen_group as tgg  # noqa: E402
import top_gen_los as tgl  # noqa: E402
import top_gen_los_dir as tgld  # noqa: E402
import top_gen_triggers as tgt  # noqa: E402
from top_resets import RESET_CYCLES, RESET_KINDS  # noqa: E402

NUM_DOMAINS = 4

# Chain capture fields of the descriptor and of EP_CFG0
DESC_CHAIN_BIT = 47
DESC_CHAIN_ADDR = 40
CFG0_CHAIN_BIT = 23

# Abort kinds and points of the chain_abort line
ABORT_PIN, ABORT_SOFTWARE = 0, 1
POINT_DRAIN, POINT_WAIT, POINT_TESTER = 0, 1, 2

# Diagnosis campaigns
DIAG_PATTERNS = 16
DIAG_SESSIONS = 40
DIAG_CANDIDATES = 600
ISO_DELAYS = (2, 9, 31, 70)

# Link figures of the LOS budget, in tenths of a percent, by settle
LOC_LINK_LIMITS = {0: 85, 2: 75}
LOS_LINK_FIGURES = {0: (848, 727), 2: (800, 686)}
LOS_LINK_LIMIT = 85

SLVERR_HOLD = 200

LINK_PATTERNS = 48
EVERY_PATTERNS = 24
DIRECTED_TRIES = 64

# Reset cases: fail removes before the reset, session lengths
RESET_REMOVES = 2
RESET_FAULTY_PATTERNS = 32
RESET_LONG_PATTERNS = 400

# Pattern whose capture reads the driven random source
X_PATTERN = 4
X_CHAIN = gen.X_PRONE_CHAINS[0]


# ============================================================================
# Image and case writers
# ============================================================================

class ChainImage(gen.Image):
    """Memory image that gives a chain table to every session with one."""

    def __init__(self, base=0x1000):
        super().__init__(base)
        self.chain_tables = {}
        self.chain_descriptors = []
        self.descriptors = 0

    def put_tables(self, session, label):
        addrs = super().put_tables(session, label)
        table = getattr(session, "chain_table", None)
        if table is not None:
            address = self.alloc(64 * len(table), f"chains {label}")
            for w, parity in enumerate(table):
                for k, word in enumerate(model.chain_words(parity)):
                    self.put64(address + 64 * w + 8 * k, word)
            self.chain_tables[tuple(addrs)] = address
        return addrs

    def put_descriptor(self, address, word0, cfg, table_addrs):
        chain_addr = self.chain_tables.get(tuple(table_addrs))
        if chain_addr is not None:
            word0 |= 1 << DESC_CHAIN_BIT
        super().put_descriptor(address, word0, cfg, table_addrs)
        if chain_addr is not None:
            self.put64(address + DESC_CHAIN_ADDR, chain_addr)
            members = (word0 >> 56) & 0xF or 1 << (word0 & 0x3)
            self.chain_descriptors.append((self.descriptors, members, chain_addr,
                                           cfg.num_windows))
        self.descriptors += 1

    def table_lines(self):
        """chain_table line of every descriptor with chain capture, in image order."""
        labels = {low: label.replace(" ", "_") for low, _, label in self.regions}
        return [line("chain_table", [k, members, address, windows], labels[address])
                for k, members, address, windows in self.chain_descriptors]


def vector_lines(key, entry, bits):
    words = model.chain_words(bits)
    return [line(key, [entry, part] + words[4 * part:4 * part + 4]) for part in range(2)]


class ChainLines:
    """Chain capture evaluation and expectation lines, ahead of a case class."""

    chain_int = 0

    def image_class(self, base):
        self.image = ChainImage(base)
        return self.image

    def responses(self, session):
        states, good, bad = super().responses(session)
        cfg = session.cfg
        flop = getattr(session, "flop_fault", None)
        if flop is not None:
            bad = self.plant.capture_inverted(states, flop, cfg.launch_shift)
        drive = getattr(session, "xdrive", None)
        if drive is not None:
            pattern, value = drive
            width = len(gen.X_PRONE_CHAINS) * cfg.chain_len
            random_in = np.zeros((cfg.patterns, width), dtype=np.uint8)
            random_in[pattern] = model.int_to_bits([value], width)[0]
            bad = self.plant.capture(states, launch_shift=cfg.launch_shift, random_in=random_in)
        return states, good, bad

    def evaluate(self, session):
        _, good, bad = self.responses(session)
        chain = getattr(session, "chain", False)
        # A chain capture session waits for the drain, so no failing window is lost
        depth = session.cfg.num_windows if chain else model.FAIL_FIFO_DEPTH
        self.judge(session, good, bad, depth)
        if not hasattr(session, "fail_entries"):
            session.fail_entries = []
        if chain:
            chain_evaluate(self.tables, session, good, bad)

    def faillog_lines(self, session):
        lines = super().faillog_lines(session)
        out = []
        for text, (window, _, _) in zip(lines, getattr(session, "fail_entries", [])):
            entry = self.entries_written
            self.entries_written += 1
            out.append(text)
            if getattr(session, "chain", False) and window not in session.chain_dropped:
                out += vector_lines("chainvec", entry, session.chain_vectors[window])
                out += vector_lines("chainraw", entry, session.chain_raw[window])
        return out

    def write(self, directory, program_base=0x1000):
        self.entries_written = 0
        super().write(directory, program_base)
        gen.insert_lines(os.path.join(directory, f"{self.name}.cfg"), self.image.table_lines())
        lines = [line("chain_int", [self.chain_int])] if self.chain_int else []
        tester = getattr(self, "tester", None)
        if tester is not None:
            for entry, (window, last, signature) in enumerate(tester.fail_entries):
                lines.append(line("tester_fail", [tester.domain, window, last,
                                                  signature & 0xFFFF_FFFF, signature >> 32]))
                lines += vector_lines("chainraw", entry, tester.chain_raw[window])
        gen.insert_lines(os.path.join(directory, f"{self.name}.exp"), lines)


class ChainCase(ChainLines, gen.Case):
    pass


class ChainLosCase(tgld.LosLines, ChainCase):
    """Chain case with the LOS shape lines of its LOS sessions."""

    def write(self, directory, program_base=0x1000):
        super().write(directory, program_base)
        self.append_settings(directory)


class ChainGroupCase(ChainLines, tgg.GroupCase):
    def cfg_words(self, session):
        words = super().cfg_words(session)
        words[0] |= int(getattr(session, "chain", False)) << CFG0_CHAIN_BIT
        return words


class ChainProgramsCase(ChainLines, tgt.ProgramsCase):
    """Programs started one after the other by the bench, each with its result."""

    def __init__(self, name, plant, tables):
        super().__init__(name, plant, tables)
        self.program_results = []

    def program_line(self, index, base, trigger):
        result = self.program_results[index]
        return line("chain_program", [index, base, gen.PROG_RESULT[result]], result)


def chain_evaluate(tables, session, good, bad):
    """Chain table, faulty parities and failing-chain vectors of a session."""
    cfg = session.cfg
    table = model.chain_parities(tables, cfg, session.seeds, session.static_mask, good)
    raw = table if bad is None else model.chain_parities(tables, cfg, session.seeds,
                                                         session.static_mask, bad)
    vectors = model.failing_chains(table, raw)
    failing = {window for window, _, _ in session.fail_entries}
    for w in range(cfg.num_windows):
        if w not in failing and vectors[w].any():
            raise RuntimeError(f"window {w} passes with a failing chain")
    session.chain_table = table
    session.chain_raw = raw
    session.chain_vectors = vectors
    if not hasattr(session, "chain_dropped"):
        session.chain_dropped = set()


class FlopFaultPlant(gen.ChainPlant):
    """Behavioral chains with one flop whose captured value is inverted."""

    def capture_inverted(self, states, flop, launch_shift):
        chain, index = flop
        f = states.astype(np.uint8)
        for _ in range(1 if launch_shift else 2):
            f = super().capture(f, launch_shift=True)
            f[:, chain, index] ^= 1
        return f


# ============================================================================
# Sessions
# ============================================================================

def chain_session(domain, cfg, seeds, static_mask, chain=True, **kwargs):
    session = gen.Session(domain, cfg, seeds, static_mask, **kwargs)
    session.chain = chain
    session.chain_dropped = set()
    return session


def diag_cfg(length, launch_shift=False, reseed=4, patterns=DIAG_PATTERNS, window=1,
             window_reset=True):
    return model.SessionCfg(patterns=patterns, chain_len=length, window=window, reseed=reseed,
                            window_reset=window_reset, launch_shift=launch_shift)


_CANDIDATES = {}


def candidate_faults(plant, rng):
    """Stuck-at faults that leave shifting intact, sampled once per plant and
    given in an order of the caller's draw."""
    if id(plant) not in _CANDIDATES:
        _CANDIDATES[id(plant)] = plant.sample_faults(random.Random(len(plant.fault_sites)),
                                                     DIAG_CANDIDATES)
    pool = _CANDIDATES[id(plant)]
    return rng.sample(pool, len(pool))


def failing_faults(case, cfg, seeds, rng, count, accept=lambda windows: True):
    """count sampled stuck-at faults that fail the session, each with its windows."""
    probe = ChainCase("probe", case.plant, case.tables)
    key = object()
    found = []
    for fault in candidate_faults(case.plant, rng):
        trial = chain_session(0, cfg, seeds, gen.xprone_mask(), fault=fault, shared=key)
        probe.evaluate(trial)
        windows = [window for window, _, _ in trial.fail_entries]
        if windows and accept(windows):
            found.append((fault, windows))
            if len(found) == count:
                return found
    raise RuntimeError(f"top_gen_chain: {case.name}: only {len(found)} faults fail as wanted")


def detects(plant, tables, cfg, seed, fault, static_mask):
    """True when the stuck-at fault is seen in a pattern loaded from seed alone."""
    single = model.SessionCfg(patterns=1, chain_len=cfg.chain_len, reseed=1,
                              launch_shift=cfg.launch_shift)
    bits = model.scan_in_bits(tables, single, [seed])
    state = model.loaded_state(bits[0], cfg.chain_len)[None]
    good = plant.capture(state, launch_shift=cfg.launch_shift)
    bad = plant.capture(state, fault, launch_shift=cfg.launch_shift)
    return bool(np.any((good[0] ^ bad[0]) & (1 - static_mask)[:, None]))


def directed_seeds(plant, tables, cfg, fault, failing, rng):
    """Seeds of a session reseeded every pattern, without mask seeds, drawn
    until the fault is seen exactly in the patterns of failing, or None."""
    static_mask = gen.xprone_mask()
    seeds = []
    for p in range(cfg.patterns):
        for _ in range(DIRECTED_TRIES):
            seed = gen.random_seeds(rng, 1)[0]
            if detects(plant, tables, cfg, seed, fault, static_mask) == (p in failing):
                seeds.append(seed)
                break
        else:
            return None
    return seeds


def directed_fault(case, cfg, failing, rng):
    """A sampled stuck-at fault and seeds that fail exactly the patterns of failing."""
    for fault in candidate_faults(case.plant, rng):
        seeds = directed_seeds(case.plant, case.tables, cfg, fault, failing, rng)
        if seeds is not None:
            return fault, seeds
    raise RuntimeError(f"top_gen_chain: {case.name}: no fault could be directed")


def check_log(case, session, windows):
    got = [window for window, _, _ in session.fail_entries]
    if got != list(windows):
        raise RuntimeError(f"top_gen_chain: {case.name}: session on domain {session.domain} "
                           f"fails windows {got}, expected {list(windows)}")


def even_windows(session):
    """Failing windows in which some chain's errors cancel in the parity."""
    count = 0
    for window, _, _ in session.fail_entries:
        if not session.chain_vectors[window].any():
            count += 1
    return count


# ============================================================================
# Diagnosis campaigns
# ============================================================================

def diag_case(name, plant, tables, case_class=None):
    """One session at a time, rotating over the domains."""
    case = (case_class or ChainCase)(name, plant, tables)
    case.set("plant", 0, plant.chain_len)
    case.set("trigger", 1)
    case.set("budget", 1)
    return case


def make_faults_sa(plant, tables, rng):
    case = diag_case("chain_faults_sa", plant, tables)
    cfg = diag_cfg(plant.chain_len)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    shared = object()
    chosen = failing_faults(case, cfg, seeds, rng, DIAG_SESSIONS)
    for k, (fault, _) in enumerate(chosen):
        case.add(chain_session(k % NUM_DOMAINS, cfg, seeds, gen.xprone_mask(), fault=fault,
                               shared=shared))
    return case


def make_faults_los(plant, tables, rng):
    case = diag_case("chain_faults_los", plant, tables, ChainLosCase)
    for d, delay in enumerate(ISO_DELAYS):
        case.set("iso_delay", d, delay)
    cfg = diag_cfg(plant.chain_len, launch_shift=True)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    states, good = tgl.loaded_and_good(plant, tables, cfg, seeds)
    by_direction = {0: [], 1: []}
    for tfault in plant.sample_transition_faults(rng, DIAG_CANDIDATES):
        found = by_direction[tfault[1]]
        if len(found) == DIAG_SESSIONS // 2:
            if all(len(v) == DIAG_SESSIONS // 2 for v in by_direction.values()):
                break
            continue
        init = gen.random_init(rng, plant.chain_len)
        bad = plant.transition_capture(states, tfault, cfg, init, good)
        if tgl.windows_of(plant, tables, cfg, seeds, gen.xprone_mask(), states, good, bad):
            found.append((tfault, init))
    chosen = by_direction[0] + by_direction[1]
    if len(chosen) != DIAG_SESSIONS:
        raise RuntimeError(f"top_gen_chain: only {len(chosen)} transition faults fail")
    rng.shuffle(chosen)
    shared = object()
    for k, (tfault, init) in enumerate(chosen):
        case.add(chain_session(k % NUM_DOMAINS, cfg, seeds, gen.xprone_mask(), shared=shared,
                               tfault=tfault, init=init))
    return case


# ============================================================================
# Long chains: link load and full chain buffer
# ============================================================================

def make_link(chain_plant, tables, rng, settle, launch_shift):
    mode = "los_" if launch_shift else ""
    case = (ChainLosCase if launch_shift else ChainCase)(f"chain_link_{mode}s{settle}",
                                                        chain_plant, tables)
    case.set("plant", 1, chain_plant.chain_len)
    case.set("trigger", 1)
    case.set("budget", 16)
    case.set("stall_check", 1)
    if launch_shift:
        case.set("los_stall_check", 1)
        case.set("link_load", LOS_LINK_LIMIT)
        case.set("los_link_figures", *LOS_LINK_FIGURES[settle])
    else:
        case.set("link_load", LOC_LINK_LIMITS[settle])

    # The load is measured over the first session of every domain, which has
    # chain capture on. The same session follows with it off.
    cfg = model.SessionCfg(patterns=LINK_PATTERNS, chain_len=chain_plant.chain_len, divider=1,
                           settle=settle, window=1, reseed=1, window_reset=True,
                           launch_shift=launch_shift)
    static_mask = np.zeros(gen.NUM_CHAINS, dtype=np.uint8)
    seeds = [gen.random_seeds(rng, cfg.num_seeds, True) for _ in range(NUM_DOMAINS)]
    for chain in (True, False):
        for d in range(NUM_DOMAINS):
            case.add(chain_session(d, cfg, seeds[d], static_mask, chain=chain))
    return case


def check_link(case):
    on = [s for s in case.sessions if s.chain]
    off = [s for s in case.sessions if not s.chain]
    for first, second in zip(on, off):
        if first.goldens != second.goldens or first.verdict != "PASS" \
                or second.verdict != "PASS":
            raise RuntimeError(f"top_gen_chain: {case.name}: chain capture changes a signature")


def make_every(plant, tables, rng, settle):
    """A flop fault that fails every window of one pattern at L = 32, beside
    a fault-free chain session."""
    case = ChainCase(f"chain_every_s{settle}", plant, tables)
    case.set("plant", 1, plant.chain_len)
    case.set("trigger", 1)
    case.set("budget", 16)
    cfg = model.SessionCfg(patterns=EVERY_PATTERNS, chain_len=plant.chain_len, divider=1,
                           settle=settle, window=1, reseed=1, window_reset=True)
    static_mask = np.zeros(gen.NUM_CHAINS, dtype=np.uint8)
    faulty = case.add(chain_session(0, cfg, gen.random_seeds(rng, cfg.num_seeds), static_mask))
    faulty.flop_fault = (rng.randrange(gen.NUM_CHAINS), rng.randrange(plant.chain_len))
    case.set("chain_plant_fault", 0, 0, *faulty.flop_fault)
    case.set("chain_stalls", 0, 1)
    case.add(chain_session(1, cfg, gen.random_seeds(rng, cfg.num_seeds, True), static_mask))
    return case, {id(faulty): list(range(cfg.num_windows))}


# ============================================================================
# Directed gate-plant cases
# ============================================================================

def gate_case(name, plant, tables, kind=None):
    case = (kind or ChainCase)(name, plant, tables)
    case.set("plant", 0, plant.chain_len)
    case.set("trigger", 1)
    return case


def make_last_pattern(plant, tables, rng):
    """Failing windows that end on the session's last pattern, in cumulative
    windows with a short last one and in windows of one pattern."""
    case = gate_case("chain_last_pattern", plant, tables)
    case.set("budget", 16)
    last = {}
    for d, (window, reset, failing) in enumerate(((3, False, {7}), (1, True, {2, 7}))):
        cfg = diag_cfg(plant.chain_len, reseed=1, patterns=8, window=window,
                       window_reset=reset)
        fault, seeds = directed_fault(case, cfg, failing, rng)
        session = case.add(chain_session(d, cfg, seeds, gen.xprone_mask(), fault=fault))
        last[id(session)] = sorted({p // window for p in failing})
    return case, last


def make_xprone(plant, tables, rng):
    """X-prone chain 30 unmasked, with its random source driven with a known
    word in one capture, then the same session with it masked."""
    case = gate_case("chain_xprone", plant, tables)
    cfg = diag_cfg(plant.chain_len, reseed=2, patterns=8)
    seeds = gen.random_seeds(rng, cfg.num_seeds, True)
    entry = X_PATTERN // cfg.reseed
    seeds[entry] = (seeds[entry][0], 0)
    static_mask = gen.xprone_mask()
    static_mask[X_CHAIN] = 0
    width = len(gen.X_PRONE_CHAINS) * cfg.chain_len
    while True:
        value = rng.getrandbits(width)
        session = chain_session(1, cfg, seeds, static_mask.copy())
        session.xdrive = (X_PATTERN, value)
        ChainCase("probe", plant, tables).evaluate(session)
        flagged = np.flatnonzero(session.chain_vectors[X_PATTERN])
        if list(flagged) == [X_CHAIN]:
            break
    case.add(session)
    case.set("chain_xdrive", 1, X_PATTERN, value)
    case.add(chain_session(1, cfg, seeds, gen.xprone_mask()))
    return case


def make_crc_read(plant, tables, rng):
    case = gate_case("chain_crc_read", plant, tables)
    cfg = diag_cfg(plant.chain_len, patterns=12)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    ((fault, _),) = failing_faults(case, cfg, seeds, rng, 1, lambda w: 3 <= len(w) <= 6)
    case.add(chain_session(1, cfg, seeds, gen.xprone_mask(), fault=fault))
    case.set("chain_inject", 1, 1, 2)
    return case


def make_slverr(plant, tables, rng, name, ended):
    """SLVERR on the chain table entry of one failing window, drained while
    the session runs or after its ENDED, then a session on the same domain."""
    case = gate_case(name, plant, tables)
    cfg = diag_cfg(plant.chain_len, reseed=1, patterns=12)
    failing = {11} if ended else {2, 5, 9}
    fault, seeds = directed_fault(case, cfg, failing, rng)
    session = case.add(chain_session(0, cfg, seeds, gen.xprone_mask(), fault=fault))
    window = 11 if ended else 5
    session.chain_dropped = {window}
    # After ENDED the bench holds the error burst until after the release
    case.set("chain_slverr", 0, window, window, int(ended), SLVERR_HOLD if ended else 0,
             label="chains_0")
    other = diag_cfg(plant.chain_len, patterns=6)
    case.add(chain_session(0, other, gen.random_seeds(rng, other.num_seeds, True),
                           gen.xprone_mask()))
    return case, {id(session): sorted(failing)}


def make_slverr_group(plant, tables, rng):
    """Group of three with faults in members 0 and 2 that fail different
    windows. The table entry of a window that only member 0 fails answers
    SLVERR, and member 1 is fault-free."""
    case = gate_case("chain_slverr_group", plant, tables, ChainGroupCase)
    case.set("budget", 16)
    cfg = diag_cfg(plant.chain_len, patterns=8)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    found = failing_faults(case, cfg, seeds, rng, 16, lambda w: len(w) <= 4)
    for first, windows_first in found:
        for second, windows_second in found:
            only = sorted(set(windows_first) - set(windows_second))
            if only and len(windows_first) >= 2 and len(windows_second) <= 2:
                group = tgg.Group(0b0111, cfg, seeds, gen.xprone_mask(),
                                  faults={0: first, 2: second})
                case.group(group)
                for s in group.sessions:
                    s.chain = True
                    s.chain_dropped = {only[0]} if s.domain == 0 else set()
                # Every member reads the group's table, descriptor 0
                case.set("chain_slverr", 0, only[0], only[0], label="chains_0")
                return case
    raise RuntimeError("top_gen_chain: no fault pair for the group SLVERR case")


def make_group_fault(plant, tables, rng):
    """Group of four with a fault in member 2, then the descriptor alone on
    that member."""
    case = gate_case("chain_group_fault", plant, tables, ChainGroupCase)
    case.set("budget", 16)
    cfg = diag_cfg(plant.chain_len, patterns=12)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    ((fault, _),) = failing_faults(case, cfg, seeds, rng, 1, lambda w: len(w) >= 3)
    group = case.group(tgg.Group(0b1111, cfg, seeds, gen.xprone_mask(), faults={2: fault}))
    case.alone(group, 2)
    for s in case.sessions:
        s.chain = True
        s.chain_dropped = set()
    return case


def make_aborts(plant, tables, rng):
    """A chain session aborted in its drain or while the sequencer waits for
    the chain buffer, then a program with a chain session on the same domain."""
    cases = []
    cfg = diag_cfg(plant.chain_len)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    probe = gate_case("chain_abort_probe", plant, tables)
    ((fault, _),) = failing_faults(probe, cfg, seeds, rng, 1,
                                   lambda w: len(w) == cfg.num_windows)
    for name, kind, point in (("chain_abort_drain", ABORT_PIN, POINT_DRAIN),
                              ("chain_abort_wait", ABORT_SOFTWARE, POINT_WAIT)):
        case = ChainProgramsCase(name, plant, tables)
        case.set("plant", 0, plant.chain_len)
        case.set("unlock_table", 1)
        aborted = case.program("key_off", [chain_session(2, cfg, seeds, gen.xprone_mask(),
                                                         fault=fault)])
        after = case.program("key_off", [chain_session(2, cfg, seeds, gen.xprone_mask(),
                                                       fault=fault)])
        case.runs = [(aborted, ["ABORT"]), (after, None)]
        case.program_results = ["ABORTED", "FAIL"]
        case.set("chain_abort", kind, 2, point)
        cases.append(case)
    return cases


def make_log_full(plant, tables, rng):
    """Sessions with chain capture off on domain 1 that fill the register fail
    log, then a chain session on domain 2 failing every window, so the
    bench can meet both logs full and the keep decision with a pop."""
    case = gate_case("chain_log_full", plant, tables)
    case.set("budget", 1)
    cfg = diag_cfg(plant.chain_len)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    # At most the fail FIFO's depth each, so every window reaches the log
    found = failing_faults(case, cfg, seeds, rng, 3,
                           lambda w: 6 <= len(w) <= model.FAIL_FIFO_DEPTH)
    for fault, _ in found:
        case.add(chain_session(1, cfg, seeds, gen.xprone_mask(), chain=False, fault=fault))
    every = diag_cfg(plant.chain_len, patterns=24)
    every_seeds = gen.random_seeds(rng, every.num_seeds)
    ((fault, _),) = failing_faults(case, every, every_seeds, rng, 1,
                                   lambda w: len(w) == every.num_windows)
    case.add(chain_session(2, every, every_seeds, gen.xprone_mask(), fault=fault))
    case.set("chain_log_full", 1, 2)
    case.chain_int = 1
    return case


def tester_lines(case, tester):
    cfg = tester.cfg
    words = [tgg.cfg0_word(cfg) | 1 << CFG0_CHAIN_BIT, tgg.cfg1_word(cfg), tgg.HS_TIMEOUT]
    case.set("tester_cfg", tester.domain, *words, cfg.patterns, cfg.num_windows)
    for k, word in enumerate(tgg.mask_words(tester.static_mask)):
        case.set("tester_mask", tester.domain, k, word)
    for k, (prpg, mask) in enumerate(tester.seeds[:cfg.num_seeds]):
        case.set("tester_seed", tester.domain, k, prpg, mask & 0xFFFF_FFFF)
    for k, golden in enumerate(tester.goldens):
        case.set("tester_golden", tester.domain, k, golden)
    net, value = tester.fault
    case.set("fault", tester.domain, 0, net, value,
             label=f"u_plant{tester.domain}.{case.plant.net_names[net]}")


def make_jtag(plant, tables, rng, name, every):
    """A chain session started over JTAG on domain 0 beside a program on the
    other domains. With every set its fault fails every window and the
    tester never removes an entry, until abort_req."""
    case = gate_case(name, plant, tables)
    case.set("budget", 16)
    case.set("unlock_table", 1)
    case.set("watchdog", 0x200000)
    cfg = diag_cfg(plant.chain_len, patterns=12)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    accept = (lambda w: len(w) == cfg.num_windows) if every else (lambda w: 2 <= len(w) <= 6)
    ((fault, _),) = failing_faults(case, cfg, seeds, rng, 1, accept)
    tester = chain_session(0, cfg, seeds, gen.xprone_mask(), fault=fault)
    ChainCase("probe", plant, tables).evaluate(tester)
    case.tester = tester
    tester_lines(case, tester)
    if every:
        case.set("chain_abort", ABORT_PIN, 0, POINT_TESTER)
    other = diag_cfg(plant.chain_len, patterns=8)
    other_seeds = gen.random_seeds(rng, other.num_seeds)
    ((other_fault, _),) = failing_faults(case, other, other_seeds, rng, 1,
                                         lambda w: len(w) <= 4)

    # Started after the tester session has ended, which a domain 0 session
    # shows, because a program would abort it in CLEAN
    case.add(chain_session(0, other, gen.random_seeds(rng, other.num_seeds, True),
                           gen.xprone_mask()))
    case.add(chain_session(1, other, other_seeds, gen.xprone_mask(), fault=other_fault))
    return case


def make_resets(plant, tables, rng):
    """Each reset alone in the drain of a session that fails every window,
    beside long chain sessions on the other domains."""
    cases = []
    length = plant.chain_len
    every = diag_cfg(length, patterns=RESET_FAULTY_PATTERNS)
    every_seeds = gen.random_seeds(rng, every.num_seeds)
    probe = gate_case("chain_reset_probe", plant, tables)
    ((fault, _),) = failing_faults(probe, every, every_seeds, rng, 1,
                                   lambda w: len(w) == every.num_windows)
    for name, kind, domain in RESET_KINDS:
        case = gate_case(f"chain_reset_{'power' if name == 'pwr' else name}", plant, tables)
        for d in range(NUM_DOMAINS):
            if d == domain:
                session = case.add(chain_session(d, every, every_seeds, gen.xprone_mask(),
                                                 fault=fault))
                continue
            cfg = model.SessionCfg(patterns=RESET_LONG_PATTERNS, chain_len=length, window=16,
                                   reseed=8)
            case.add(chain_session(d, cfg, gen.random_seeds(rng, cfg.num_seeds, True),
                                   gen.xprone_mask()))
        if name == "pwr":
            case.evaluate(session)
            session.verdict = "ERROR"
        else:
            # The rerun after por_n or rst_n is a second isolation of the domain
            net, value = fault
            case.set("fault", domain, 1, net, value,
                     label=f"u_plant{domain}.{plant.net_names[net]}")
        case.set("budget", 16)
        case.set("chain_reset", kind, domain, RESET_REMOVES, RESET_CYCLES)
        case.set("unlock_table", 1)
        case.set("watchdog", 0x200000)
        cases.append(case)
    return cases


# ============================================================================
# Main
# ============================================================================

def evaluate_case(case):
    started = time.time()
    if isinstance(case, tgg.GroupCase):
        case.evaluate_all()
    for s in case.sessions:
        if s.goldens is None:
            case.evaluate(s)
    flagged = sum(len(s.fail_entries) - len(s.chain_dropped)
                  for s in case.sessions if getattr(s, "chain", False))
    even = sum(even_windows(s) for s in case.sessions if getattr(s, "chain", False))
    print(f"top_gen_chain: {case.name}: {len(case.sessions)} sessions, {flagged} windows with "
          f"a vector, {even} of them with no odd chain, {time.time() - started:.1f} s",
          flush=True)


def make_cases(gate_plant, chain_plant, tables, seed):
    cases = [make_faults_sa(gate_plant, tables, random.Random(seed)),
             make_faults_los(gate_plant, tables, random.Random(seed + 1))]
    expected = {}
    rng = random.Random(seed + 2)
    for settle in (0, 2):
        for launch_shift in (False, True):
            cases.append(make_link(chain_plant, tables, rng, settle, launch_shift))
        case, windows = make_every(chain_plant, tables, rng, settle)
        expected.update(windows)
        cases.append(case)
    rng = random.Random(seed + 3)
    case, windows = make_last_pattern(gate_plant, tables, rng)
    expected.update(windows)
    cases.append(case)
    cases.append(make_xprone(gate_plant, tables, rng))
    cases.append(make_crc_read(gate_plant, tables, rng))
    for name, ended in (("chain_slverr_run", False), ("chain_slverr_ended", True)):
        case, windows = make_slverr(gate_plant, tables, rng, name, ended)
        expected.update(windows)
        cases.append(case)
    cases.append(make_slverr_group(gate_plant, tables, rng))
    cases += make_aborts(gate_plant, tables, rng)
    cases.append(make_log_full(gate_plant, tables, rng))
    cases.append(make_group_fault(gate_plant, tables, rng))
    cases.append(make_jtag(gate_plant, tables, rng, "chain_jtag", False))
    cases.append(make_jtag(gate_plant, tables, rng, "chain_jtag_abort", True))
    cases += make_resets(gate_plant, tables, random.Random(seed + 4))

    for case in cases:
        evaluate_case(case)
        for s in case.sessions:
            if id(s) in expected:
                check_log(case, s, expected[id(s)])
        if case.name.startswith("chain_link"):
            check_link(case)
    return cases


def main():
    gen.fix_hash_seed()

    parser = gen.plant_parser("failing-chain capture cases")
    parser.add_argument("--long-chain-len", type=int, default=32)
    parser.add_argument("--seed", type=int, default=31)
    args = parser.parse_args()

    tables = model.load_tables(None)
    gate_plant = gen.checked_plant(args, "top_gen_chain")
    cases = make_cases(gate_plant, FlopFaultPlant(args.long_chain_len), tables, args.seed)
    top_diag.write_cases(cases, args.outdir, random.Random(args.seed + 5))
    print(f"top_gen_chain: {len(cases)} cases")


if __name__ == "__main__":
    main()
