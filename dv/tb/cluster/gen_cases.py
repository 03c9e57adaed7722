#!/usr/bin/env python3
# ============================================================================
# gen_cases.py
# Domain cluster test cases from the reference model
# ============================================================================

import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import jlb_model as m  # noqa: E402

# ============================================================================
# Case file layout
# ============================================================================

CASE_MAGIC = 0x4A4C_4243
SESSION_MAGIC = 0x5345_5353

FLAG_WINDOW_RESET = 1 << 0
FLAG_EXACT_TIMING = 1 << 1
FLAG_XPRONE = 1 << 2
FLAG_STUCK = 1 << 3
FLAG_STUCK_VALUE = 1 << 4
FLAG_LATE_SEED = 1 << 5
FLAG_CAPTURE_ONLY = 1 << 6
FLAG_LATE_GOLDEN = 1 << 7
FLAG_KEEP_FAILS = 1 << 8
FLAG_DRAIN_LIVE = 1 << 9
FLAG_ABORT = 1 << 10
FLAG_ABORT_AFTER_ACK = 1 << 11
FLAG_CODES = 1 << 12
FLAG_LAUNCH_SHIFT = 1 << 13
FLAG_ABORT_PART = 1 << 14
FLAG_MODE_CHANGE = 1 << 15
FLAG_SCAN_EN_REFUSED = 1 << 16
FLAG_CHAIN = 1 << 17
FLAG_CHAIN_HOLD = 1 << 18
FLAG_SCAN_ERRORS = 1 << 19
FLAG_CHAIN_ZERO = 1 << 20
FLAG_ISO_HOLD = 1 << 21
FLAG_SCAN_IN_HOLD = 1 << 22

ABORT_LAUNCH = 1
ABORT_CAPTURE = 2

VERDICT_PASS = 1
VERDICT_FAIL = 2
VERDICT_ABORT = 3

HANDSHAKE_TIMEOUT = 64

# Abort pulse count that is never reached, for sessions aborted by the bench
# while it withholds the fail removes
ABORT_IN_HOLD = 0xFFFF_FFFF

# ============================================================================
# Plant
# ============================================================================


def plant_constant(length):
    c = np.arange(m.NUM_CHAINS)[:, None]
    i = np.arange(length)[None, :]
    return (((c * 5 + i * 3) % 7) == 0).astype(np.uint8)


def plant_function(state, constant):
    """Functional next state: f ^ (f[c+1] & ~f[c+3]) ^ (f[c+2] one flop down) ^ K."""
    next1 = np.roll(state, -1, axis=0)
    next2 = np.roll(state, -2, axis=0)
    next3 = np.roll(state, -3, axis=0)
    lower = np.zeros_like(state)
    lower[:, 1:] = next2[:, :-1]
    return state ^ (next1 & (1 - next3)) ^ lower ^ constant


def plant_responses(bits, cfg, stuck=None, captures=2):
    """Flop values after capture, and the values seen at unload. LOC gives two
    functional pulses and LOS one, the launch being the last shift pulse."""
    length = cfg.chain_len
    constant = plant_constant(length)
    captured = np.zeros((cfg.patterns, m.NUM_CHAINS, length), dtype=np.uint8)
    if stuck:
        chain, flop, value, capture_only = stuck
    for p in range(cfg.patterns):
        state = m.loaded_state(bits[p], length)
        if stuck and not capture_only:
            state[chain, flop:] = value
        for _pulse in range(captures):
            state = plant_function(state, constant)
            if stuck:
                state[chain, flop] = value
        captured[p] = state
    unloaded = captured.copy()
    if stuck and not capture_only:
        # bits behind the stuck flop leave the chain as its value
        unloaded[:, chain, :flop + 1] = value
    return captured, unloaded


def with_scan_errors(unloaded, cfg, errors):
    """Unloaded bits with the bench's scan-out errors. An error (j, k, c)
    inverts chain c at shift pulse k of phase j, which unloads flop L-1-k of
    pattern j-1. Phase 0 only loads, so its errors are not seen."""
    unloaded = unloaded.copy()
    for phase, pulse, chain in errors:
        if phase > 0:
            unloaded[phase - 1, chain, cfg.chain_len - 1 - pulse] ^= 1
    return unloaded


# ============================================================================
# Chain parity
# ============================================================================


def chain_parities(tables, cfg, seeds, static_mask, responses):
    """Parity of the observed unload bits of every chain in each window, as
    (windows, 512) bits. Observed bits are those the compactor sees, after the
    static mask and the X-mask of each pulse. Parity restarts at every window,
    in both window modes."""
    static_mask = np.asarray(static_mask, dtype=np.uint8).reshape(m.NUM_CHAINS)
    parities = np.zeros((cfg.num_windows, m.NUM_CHAINS), dtype=np.uint8)
    mask_state = 0
    for p in range(cfg.patterns):
        states, mask_state = m.unload_mask_states(cfg, seeds, p, mask_state)
        xmask = m.expand_mask(tables, m.int_to_bits(states, m.MASK_PRPG_W))
        unload = responses[p][:, ::-1].T
        observed = unload & (1 - static_mask)[None, :] & (1 - xmask)
        parities[p // cfg.window] ^= np.bitwise_xor.reduce(observed, axis=0)
    return parities


def vector_words(bits):
    value = m.bits_to_int(bits)
    return [(value >> (32 * n)) & 0xFFFF_FFFF for n in range(m.NUM_CHAINS // 32)]


# ============================================================================
# Sessions
# ============================================================================


class Session:
    def __init__(self, rng, patterns, chain_len, divider=1, settle=0, window=1,
                 reseed=1, window_reset=False, exact_timing=False, xprone=0,
                 zero_mask_seed=False, stuck=None, late_seed=None,
                 late_golden=None, static_masked=0, keep_fails=False,
                 drain=None, abort_at=None, abort_after_ack=False, codes=False,
                 launch_shift=False, abort_part=None, mode_change=False,
                 scan_en_refused=False, chain=False, scan_errors=None,
                 chain_hold=0, abort_in_hold=False, abort_removes=0,
                 iso_hold=False, chain_zero=False, scan_in_hold=False):
        self.cfg = m.SessionCfg(patterns=patterns, chain_len=chain_len,
                                divider=divider, settle=settle, window=window,
                                reseed=reseed, window_reset=window_reset,
                                launch_shift=launch_shift)
        self.launch_shift = launch_shift
        self.abort_part = abort_part
        self.mode_change = mode_change
        self.scan_en_refused = scan_en_refused
        self.exact_timing = exact_timing
        self.stuck = stuck
        self.late_seed = late_seed
        self.late_golden = late_golden
        self.keep_fails = keep_fails
        self.drain = drain
        self.abort_at = abort_at
        self.abort_after_ack = abort_after_ack
        self.codes = codes
        self.xprone = xprone > 0
        self.chain = chain
        self.scan_errors = list(scan_errors or [])
        self.chain_hold = chain_hold
        self.abort_removes = abort_removes
        self.iso_hold = iso_hold
        self.chain_zero = chain_zero
        self.scan_in_hold = scan_in_hold
        if abort_in_hold:
            self.abort_at = ABORT_IN_HOLD
        self.seeds = [(int(rng.integers(0, 2**63)) << 1 | int(rng.integers(0, 2)),
                       0 if zero_mask_seed else int(rng.integers(1, 2**32)))
                      for _ in range(self.cfg.num_seeds)]
        self.static_mask = np.zeros(m.NUM_CHAINS, dtype=np.uint8)
        masked = rng.choice(m.NUM_CHAINS, size=xprone + static_masked,
                            replace=False)
        self.static_mask[masked] = 1
        if stuck:
            self.static_mask[stuck[0]] = 0

    def evaluate(self, tables):
        cfg = self.cfg
        bits = m.scan_in_bits(tables, cfg, self.seeds)
        captures = 1 if self.launch_shift else 2
        _, good = plant_responses(bits, cfg, captures=captures)
        self.goldens = m.run_session(tables, cfg, self.seeds, self.static_mask,
                                     good)
        bad = good
        if self.stuck:
            _, bad = plant_responses(bits, cfg, self.stuck, captures)
        if self.scan_errors:
            bad = with_scan_errors(bad, cfg, self.scan_errors)
        if self.stuck or self.scan_errors:
            self.snapshots = m.run_session(tables, cfg, self.seeds,
                                           self.static_mask, bad)
        else:
            self.snapshots = list(self.goldens)
        self.entries, self.overflow, self.failed = m.fail_log(
            self.snapshots, self.goldens, cfg=cfg)
        if self.chain:
            # a chain capture session logs every failing window
            self.entries, self.overflow, _ = m.fail_log(
                self.snapshots, self.goldens, depth=len(self.snapshots),
                cfg=cfg)
            self.good_parity = chain_parities(tables, cfg, self.seeds,
                                              self.static_mask, good)
            self.bad_parity = chain_parities(tables, cfg, self.seeds,
                                             self.static_mask, bad)
        if self.drain:
            # drained while running: every failing window in order, and the
            # overflow flag as the drain rate intends
            self.entries, _, _ = m.fail_log(self.snapshots, self.goldens,
                                            depth=len(self.snapshots), cfg=cfg)
            self.overflow = self.drain[1]
        return self

    def words(self):
        cfg = self.cfg
        flags = 0
        flags |= FLAG_WINDOW_RESET if cfg.window_reset else 0
        flags |= FLAG_EXACT_TIMING if self.exact_timing else 0
        flags |= FLAG_XPRONE if self.xprone else 0
        stuck = self.stuck or (0, 0, 0, False)
        if self.stuck:
            flags |= FLAG_STUCK | (FLAG_STUCK_VALUE if stuck[2] else 0)
            flags |= FLAG_CAPTURE_ONLY if stuck[3] else 0
        late = self.late_seed or self.late_golden or (0, 0)
        if self.late_seed:
            flags |= FLAG_LATE_SEED
        if self.late_golden:
            flags |= FLAG_LATE_GOLDEN
        if self.keep_fails:
            flags |= FLAG_KEEP_FAILS
        if self.drain:
            flags |= FLAG_DRAIN_LIVE
        if self.codes:
            flags |= FLAG_CODES
        if self.abort_at is not None:
            flags |= FLAG_ABORT
            flags |= FLAG_ABORT_AFTER_ACK if self.abort_after_ack else 0
            late = (0, self.abort_at)
        if self.abort_part is not None:
            flags |= FLAG_ABORT | FLAG_ABORT_PART
            late = self.abort_part
        flags |= FLAG_LAUNCH_SHIFT if self.launch_shift else 0
        flags |= FLAG_MODE_CHANGE if self.mode_change else 0
        flags |= FLAG_SCAN_EN_REFUSED if self.scan_en_refused else 0
        flags |= FLAG_CHAIN if self.chain else 0
        flags |= FLAG_CHAIN_HOLD if self.chain_hold else 0
        flags |= FLAG_SCAN_ERRORS if self.scan_errors else 0
        flags |= FLAG_CHAIN_ZERO if self.chain_zero else 0
        flags |= FLAG_ISO_HOLD if self.iso_hold else 0
        flags |= FLAG_SCAN_IN_HOLD if self.scan_in_hold else 0
        # the isolation hold reads registers before the acknowledge
        timeout = 4 * HANDSHAKE_TIMEOUT if self.iso_hold else HANDSHAKE_TIMEOUT
        out = [SESSION_MAGIC, cfg.patterns, cfg.chain_len, cfg.divider,
               cfg.settle, cfg.window, cfg.reseed, flags, stuck[0], stuck[1],
               late[0], late[1], timeout,
               self.drain[0] if self.drain else 0]
        mask_int = m.bits_to_int(self.static_mask)
        out += [(mask_int >> (32 * n)) & 0xFFFF_FFFF for n in range(16)]
        out.append(len(self.seeds))
        for prpg, mask in self.seeds:
            out += [prpg & 0xFFFF_FFFF, prpg >> 32, mask]
        out.append(len(self.goldens))
        for golden in self.goldens:
            out += [golden & 0xFFFF_FFFF, golden >> 32]
        verdict = VERDICT_FAIL if self.failed else VERDICT_PASS
        if self.abort_at is not None or self.abort_part is not None:
            verdict = VERDICT_ABORT
        out += [verdict, self.failed, int(self.overflow), len(self.entries)]
        for window, last, sig in self.entries:
            out += [window, last, sig & 0xFFFF_FFFF, sig >> 32]
        if self.chain:
            out += [self.chain_hold, self.abort_removes, cfg.num_windows]
            for w in range(cfg.num_windows):
                out += vector_words(self.good_parity[w])
            for window, _, _ in self.entries:
                out += vector_words(self.bad_parity[window])
        if self.scan_errors:
            out.append(len(self.scan_errors))
            for phase, pulse, chain in self.scan_errors:
                out += [phase * cfg.chain_len + pulse, chain]
        last = self.snapshots[-1]
        out += [last & 0xFFFF_FFFF, last >> 32]
        return out


# ============================================================================
# Case list
# ============================================================================


def timing_case(rng, length, launch_shift=False):
    sessions = []
    for divider in range(1, 9):
        for settle in range(3):
            if length > 32:
                shape = dict(patterns=2, window=1, reseed=1)
            else:
                shape = dict(patterns=4, window=2, reseed=2)
            sessions.append(Session(
                rng, chain_len=length, divider=divider, settle=settle,
                window_reset=bool((divider + settle) & 1), exact_timing=True,
                static_masked=int(rng.integers(0, 4)),
                launch_shift=launch_shift, **shape))
    return sessions


def fault_session(rng, want, capture_only=False, keep_fails=False, drain=None,
                  **shape):
    """Session with a stuck flop whose failing windows fit want."""
    for _attempt in range(200):
        chain = int(rng.integers(0, m.NUM_CHAINS))
        flop = int(rng.integers(0, shape["chain_len"]))
        value = int(rng.integers(0, 2))
        session = Session(rng, stuck=(chain, flop, value, capture_only),
                          keep_fails=keep_fails, drain=drain, **shape)
        session.evaluate(TABLES)
        if want(session):
            return session
    raise RuntimeError(f"no fault found for {shape}")


def random_session(rng, launch_shift=False):
    length = int(rng.choice([1, 2, 5, 31, 32, 64, 256], p=[.15, .15, .15, .2, .2, .1, .05]))
    patterns = int(rng.integers(1, 9 if length < 64 else 4))
    return Session(
        rng, patterns=patterns, chain_len=length,
        divider=int(rng.integers(1, 9)), settle=int(rng.integers(0, 3)),
        window=int(rng.integers(1, patterns + 3)),
        reseed=int(rng.integers(1, patterns + 3)),
        window_reset=bool(rng.integers(0, 2)),
        xprone=int(rng.integers(0, 3)), static_masked=int(rng.integers(0, 3)),
        zero_mask_seed=bool(rng.integers(0, 4) == 0), launch_shift=launch_shift)


def late_seed_session(rng, chain_len, divider, settle, reseed, index,
                      launch_shift=False):
    session = Session(rng, patterns=8, chain_len=chain_len, divider=divider,
                      settle=settle, window=3, reseed=reseed,
                      window_reset=bool(reseed & 1), launch_shift=launch_shift)
    period = m.pattern_cycles(session.cfg)
    session.late_seed = (index, reseed * period + int(rng.integers(60, 400)))
    return session


def late_golden_session(rng, chain_len, divider, settle, window, index,
                        launch_shift=False):
    session = Session(rng, patterns=8, chain_len=chain_len, divider=divider,
                      settle=settle, window=window, reseed=2,
                      window_reset=bool(window & 1), launch_shift=launch_shift)
    period = m.pattern_cycles(session.cfg)
    session.late_golden = (index, 3 * window * period + int(rng.integers(60, 300)))
    return session


def build_cases():
    cases = {}

    def rng_for(name):
        return np.random.default_rng(sum(map(ord, name)) * 7919)

    for length in (1, 2, 31, 32, 256):
        name = f"timing_l{length}"
        cases[name] = timing_case(rng_for(name), length)

    rng = rng_for("reseed")
    cases["reseed"] = [
        Session(rng, patterns=16, chain_len=31, divider=1, settle=2, window=4,
                reseed=1),
        Session(rng, patterns=10, chain_len=32, divider=2, settle=0, window=3,
                reseed=1, window_reset=True),
        Session(rng, patterns=12, chain_len=2, divider=1, settle=1, window=5,
                reseed=3, window_reset=True),
        Session(rng, patterns=9, chain_len=1, divider=3, settle=0, window=2,
                reseed=7),
        Session(rng, patterns=5, chain_len=32, divider=1, settle=1, window=1,
                reseed=1, zero_mask_seed=True),
        Session(rng, patterns=40, chain_len=32, divider=1, settle=2, window=1,
                reseed=1, window_reset=True),
        Session(rng, patterns=24, chain_len=32, divider=1, settle=0, window=1,
                reseed=1),
    ]

    rng = rng_for("windows")
    cases["windows"] = [
        Session(rng, patterns=7, chain_len=31, window=3, reseed=2),
        Session(rng, patterns=7, chain_len=31, window=3, reseed=2,
                window_reset=True),
        Session(rng, patterns=6, chain_len=32, divider=2, window=3, reseed=4),
        Session(rng, patterns=6, chain_len=32, divider=2, window=3, reseed=4,
                window_reset=True),
        Session(rng, patterns=5, chain_len=2, window=100, reseed=9),
        Session(rng, patterns=4, chain_len=32, settle=2, window=65535, reseed=255,
                window_reset=True),
    ]

    rng = rng_for("single")
    cases["single"] = [
        Session(rng, patterns=1, chain_len=1, window=1, reseed=1),
        Session(rng, patterns=1, chain_len=32, divider=3, settle=1, window=1,
                reseed=1, window_reset=True),
        Session(rng, patterns=1, chain_len=256, window=5, reseed=3),
        Session(rng, patterns=1, chain_len=2, divider=8, settle=2, window=2,
                reseed=255),
    ]

    rng = rng_for("masking")
    cases["masking"] = [
        Session(rng, patterns=6, chain_len=31, window=2, reseed=2, xprone=12),
        Session(rng, patterns=4, chain_len=32, window=1, reseed=1, xprone=40,
                window_reset=True, zero_mask_seed=True),
        Session(rng, patterns=3, chain_len=2, divider=2, window=3, reseed=1,
                xprone=100),
    ]

    rng = rng_for("fault_fail")
    cases["fault_fail"] = [
        fault_session(rng, lambda s: 1 <= s.failed <= 6, patterns=6,
                      chain_len=31, window=1, reseed=2, window_reset=True),
        fault_session(rng, lambda s: 1 <= s.failed < 6 and s.entries[0][0] > 0,
                      capture_only=True, patterns=8, chain_len=31, window=1,
                      reseed=2, window_reset=True),
        fault_session(rng, lambda s: 1 <= s.failed <= 3, patterns=6,
                      chain_len=32, window=2, reseed=3, window_reset=False),
        fault_session(rng, lambda s: s.failed >= 1, patterns=3, chain_len=2,
                      divider=2, window=1, reseed=1, window_reset=True),
        Session(rng, patterns=4, chain_len=31, window=1, reseed=1,
                window_reset=True),
    ]

    rng = rng_for("fault_overflow")
    cases["fault_overflow"] = [
        fault_session(rng, lambda s: s.failed >= 11, keep_fails=True,
                      patterns=12, chain_len=31, window=1, reseed=4,
                      window_reset=True),
        fault_session(rng, lambda s: s.failed == 9, patterns=10, chain_len=5,
                      window=1, reseed=2, window_reset=True),
        fault_session(rng, lambda s: s.failed > 8 and s.entries[-1][0] > 8,
                      capture_only=True, patterns=20, chain_len=8, window=1,
                      reseed=3, window_reset=True),
        Session(rng, patterns=3, chain_len=5, window=1, reseed=1,
                window_reset=True),
    ]

    rng = rng_for("fault_drain")
    cases["fault_drain"] = [
        fault_session(rng, lambda s: s.failed >= 10, drain=(10, 0),
                      patterns=12, chain_len=256, window=1, reseed=4,
                      window_reset=True),
        fault_session(rng, lambda s: s.failed >= 20, drain=(400, 1),
                      patterns=24, chain_len=31, window=1, reseed=4,
                      window_reset=True),
        fault_session(rng, lambda s: s.failed >= 12, drain=(40, 0),
                      capture_only=True, patterns=30, chain_len=64, divider=2,
                      window=1, reseed=5, window_reset=True),
        Session(rng, patterns=4, chain_len=31, window=1, reseed=1,
                window_reset=True),
    ]

    rng = rng_for("abort")
    cases["abort"] = [
        Session(rng, patterns=6, chain_len=32, divider=2, window=2, reseed=1,
                abort_at=2 * 32 + 10),
        Session(rng, patterns=4, chain_len=31, window=2, reseed=2),
        Session(rng, patterns=3, chain_len=256, window=1, reseed=1,
                window_reset=True, abort_at=3),
        Session(rng, patterns=3, chain_len=2, window=1, reseed=1,
                window_reset=True),
        fault_session(rng, lambda s: s.failed >= 4, patterns=8, chain_len=31,
                      window=1, reseed=2, window_reset=True),
        fault_session(rng, lambda s: s.failed >= 4, patterns=8, chain_len=31,
                      window=1, reseed=2, window_reset=True),
        Session(rng, patterns=5, chain_len=5, window=2, reseed=5),
    ]
    # the first faulty session is aborted in its seventh shift phase
    cases["abort"][4].abort_at = 6 * 31 + 5

    # Aborts in the middle of a shift phase at D = 1, so that the cycle in
    # which the sequencer sees the abort would be followed by a shift pulse.
    # dom_scan_in must keep its value from that cycle on.
    rng = rng_for("abort_scan_in")
    cases["abort_scan_in"] = [
        Session(rng, patterns=3, chain_len=100, divider=1, settle=1, window=1,
                reseed=1, abort_at=100 + 20, scan_in_hold=True),
        Session(rng, patterns=3, chain_len=100, divider=1, settle=1, window=1,
                reseed=1),
        Session(rng, patterns=4, chain_len=64, divider=1, settle=2, window=2,
                reseed=2, window_reset=True, abort_at=3 * 64 + 40,
                scan_in_hold=True),
    ]

    # Aborts a growing number of cycles after the isolation acknowledge, so
    # that one meets the sequencer in each of its states and the endpoint in
    # each state after START. The patterns are short enough that seeds and
    # goldens fall behind and the sequencer waits.
    rng = rng_for("abort_states")
    cases["abort_states"] = [
        Session(rng, patterns=3, chain_len=1, divider=1, settle=2, window=1,
                reseed=1, window_reset=True, abort_at=delay,
                abort_after_ack=True)
        for delay in range(52)
    ]

    # A push to a full seed buffer before START and a configuration write
    # during the session, each answered with its refusal code
    rng = rng_for("codes")
    cases["codes"] = [
        Session(rng, patterns=4, chain_len=8, divider=2, settle=1, window=2,
                reseed=2, codes=True),
        Session(rng, patterns=3, chain_len=8, window=1, reseed=1),
    ]

    rng = rng_for("late_seed")
    cases["late_seed"] = [
        late_seed_session(rng, 32, 1, 2, 1, 3),
        late_seed_session(rng, 2, 1, 0, 1, 2),
        late_seed_session(rng, 31, 2, 1, 2, 2),
        late_seed_session(rng, 1, 4, 2, 3, 1),
        late_golden_session(rng, 32, 1, 2, 1, 2),
        late_golden_session(rng, 2, 1, 0, 1, 1),
        late_golden_session(rng, 31, 1, 1, 2, 1),
    ]

    for n in range(4):
        name = f"random{n}"
        rng = rng_for(name)
        cases[name] = [random_session(rng) for _ in range(10)]

    los_cases(cases, rng_for)
    chain_cases(cases, rng_for)
    return cases


# ============================================================================
# Launch-on-shift cases
# ============================================================================


def los_cases(cases, rng_for):
    for length in (1, 2, 31, 32, 256):
        name = f"los_timing_l{length}"
        cases[name] = timing_case(rng_for(name), length, launch_shift=True)

    # A reseed at every boundary with S of 0 loses no cycle when the seeds
    # are there in time
    rng = rng_for("los_reseed")
    cases["los_reseed"] = [
        Session(rng, patterns=16, chain_len=32, divider=2, settle=0, window=16,
                reseed=1, exact_timing=True, launch_shift=True),
        Session(rng, patterns=12, chain_len=32, divider=1, settle=0, window=12,
                reseed=1, window_reset=True, exact_timing=True,
                launch_shift=True),
        Session(rng, patterns=10, chain_len=8, divider=4, settle=0, window=2,
                reseed=1, exact_timing=True, launch_shift=True),
        Session(rng, patterns=24, chain_len=32, divider=1, settle=0, window=1,
                reseed=1, exact_timing=True, launch_shift=True),
        Session(rng, patterns=16, chain_len=32, divider=1, settle=2, window=1,
                reseed=1, window_reset=True, exact_timing=True,
                launch_shift=True),
        Session(rng, patterns=12, chain_len=2, divider=1, settle=1, window=5,
                reseed=3, window_reset=True, launch_shift=True),
        Session(rng, patterns=9, chain_len=1, divider=3, settle=0, window=2,
                reseed=7, launch_shift=True),
        Session(rng, patterns=5, chain_len=32, divider=1, settle=1, window=1,
                reseed=1, zero_mask_seed=True, launch_shift=True),
    ]

    rng = rng_for("los_late_seed")
    cases["los_late_seed"] = [
        late_seed_session(rng, 32, 1, 0, 1, 3, launch_shift=True),
        late_seed_session(rng, 32, 1, 2, 1, 2, launch_shift=True),
        late_seed_session(rng, 2, 1, 0, 1, 2, launch_shift=True),
        late_seed_session(rng, 31, 2, 1, 2, 2, launch_shift=True),
        late_seed_session(rng, 1, 4, 0, 3, 1, launch_shift=True),
        late_golden_session(rng, 32, 1, 0, 1, 2, launch_shift=True),
        late_golden_session(rng, 2, 1, 2, 1, 1, launch_shift=True),
    ]

    # Aborts met in the launch and the capture cycle, each followed by a
    # session that passes
    rng = rng_for("los_abort")
    cases["los_abort"] = [
        Session(rng, patterns=5, chain_len=8, settle=0, window=1, reseed=1,
                window_reset=True, launch_shift=True,
                abort_part=(ABORT_LAUNCH, 2)),
        Session(rng, patterns=4, chain_len=8, settle=0, window=1, reseed=1,
                window_reset=True, launch_shift=True),
        Session(rng, patterns=5, chain_len=8, divider=2, settle=1, window=2,
                reseed=1, launch_shift=True, abort_part=(ABORT_CAPTURE, 3)),
        Session(rng, patterns=4, chain_len=8, divider=2, settle=1, window=2,
                reseed=1, launch_shift=True),
        Session(rng, patterns=4, chain_len=4, settle=2, window=1, reseed=1,
                launch_shift=True, abort_part=(ABORT_LAUNCH, 0)),
        Session(rng, patterns=4, chain_len=4, settle=0, window=1, reseed=2,
                launch_shift=True, abort_part=(ABORT_CAPTURE, 1)),
        Session(rng, patterns=6, chain_len=32, settle=0, window=1, reseed=1,
                window_reset=True, launch_shift=True),
        Session(rng, patterns=5, chain_len=8, settle=0, window=1, reseed=1,
                abort_part=(ABORT_CAPTURE, 1)),
        Session(rng, patterns=5, chain_len=8, settle=1, window=1, reseed=1,
                abort_part=(ABORT_LAUNCH, 2)),
        Session(rng, patterns=4, chain_len=8, settle=0, window=1, reseed=1,
                launch_shift=True),
    ]

    # Aborts a growing number of cycles after the isolation acknowledge, so
    # that they meet every cycle of the short LOS patterns
    rng = rng_for("los_abort_states")
    cases["los_abort_states"] = [
        Session(rng, patterns=3, chain_len=2, divider=1, settle=settle,
                window=1, reseed=1, window_reset=True, abort_at=delay,
                abort_after_ack=True, launch_shift=True)
        for settle in (0, 2) for delay in range(40)
    ]

    # Windows of one pattern back to back, and windows that end on the last
    # pattern, some with a stuck flop so that windows fail
    rng = rng_for("los_windows")
    los = dict(launch_shift=True)
    cases["los_windows"] = [
        Session(rng, patterns=6, chain_len=1, window=1, reseed=1,
                window_reset=True, **los),
        Session(rng, patterns=5, chain_len=1, window=1, reseed=2, **los),
        Session(rng, patterns=6, chain_len=2, window=1, reseed=1,
                window_reset=True, **los),
        Session(rng, patterns=7, chain_len=2, divider=2, settle=1, window=1,
                reseed=3, **los),
        Session(rng, patterns=7, chain_len=31, window=3, reseed=2, **los),
        Session(rng, patterns=6, chain_len=32, divider=2, window=3, reseed=4,
                window_reset=True, **los),
        Session(rng, patterns=5, chain_len=2, window=100, reseed=9, **los),
        fault_session(rng, lambda s: s.failed >= 1, patterns=6,
                      chain_len=31, window=1, reseed=2, window_reset=True,
                      **los),
        fault_session(rng, lambda s: s.failed >= 1, patterns=4, chain_len=2,
                      window=1, reseed=1, window_reset=True, **los),
        fault_session(rng, lambda s: s.failed >= 1 and s.entries[-1][0] == 2,
                      capture_only=True, patterns=7, chain_len=8, window=3,
                      reseed=2, window_reset=True, **los),
        Session(rng, patterns=4, chain_len=31, window=1, reseed=1,
                window_reset=True, **los),
    ]

    # Diagnosis in LOS: more failing windows than the fail FIFO holds, kept or
    # drained while the session runs
    rng = rng_for("los_fault")
    cases["los_fault"] = [
        fault_session(rng, lambda s: s.failed >= 11, keep_fails=True,
                      patterns=12, chain_len=31, window=1, reseed=4,
                      window_reset=True, **los),
        fault_session(rng, lambda s: s.failed > 8 and s.entries[-1][0] > 8,
                      capture_only=True, patterns=20, chain_len=8, window=1,
                      reseed=3, window_reset=True, **los),
        fault_session(rng, lambda s: s.failed >= 12, drain=(40, 0),
                      capture_only=True, patterns=30, chain_len=64, divider=2,
                      window=1, reseed=5, window_reset=True, **los),
        Session(rng, patterns=4, chain_len=31, window=1, reseed=1,
                window_reset=True, **los),
    ]

    # Each session takes its mode from EP_CFG0 at START
    rng = rng_for("los_loc")
    cases["los_loc"] = [
        Session(rng, patterns=4, chain_len=32, settle=0, window=2, reseed=1),
        Session(rng, patterns=4, chain_len=32, settle=0, window=2, reseed=1,
                launch_shift=True),
        Session(rng, patterns=4, chain_len=32, settle=0, window=2, reseed=1),
        Session(rng, patterns=5, chain_len=8, divider=2, settle=1, window=1,
                reseed=2, window_reset=True, launch_shift=True),
        Session(rng, patterns=5, chain_len=8, divider=2, settle=1, window=1,
                reseed=2, window_reset=True),
        Session(rng, patterns=3, chain_len=5, divider=3, settle=2, window=3,
                reseed=1, launch_shift=True),
        fault_session(rng, lambda s: s.failed >= 1, patterns=4, chain_len=8,
                      window=1, reseed=1, window_reset=True),
        fault_session(rng, lambda s: s.failed >= 1, patterns=4, chain_len=8,
                      window=1, reseed=1, window_reset=True, launch_shift=True),
        Session(rng, patterns=3, chain_len=1, window=1, reseed=1),
        Session(rng, patterns=3, chain_len=1, window=1, reseed=1,
                launch_shift=True),
    ]

    # A write of EP_CFG0 with the other mode, in the isolation and in the run
    rng = rng_for("los_codes")
    cases["los_codes"] = [
        Session(rng, patterns=4, chain_len=8, divider=2, settle=1, window=2,
                reseed=2, launch_shift=True, mode_change=True, codes=True),
        Session(rng, patterns=4, chain_len=32, settle=0, window=1, reseed=1,
                launch_shift=True, mode_change=True),
        Session(rng, patterns=4, chain_len=32, settle=0, window=1, reseed=1,
                mode_change=True),
        Session(rng, patterns=3, chain_len=8, window=1, reseed=1,
                launch_shift=True),
    ]

    rng = rng_for("los_single")
    cases["los_single"] = [
        Session(rng, patterns=1, chain_len=1, window=1, reseed=1, **los),
        Session(rng, patterns=1, chain_len=32, divider=3, settle=1, window=1,
                reseed=1, window_reset=True, **los),
        Session(rng, patterns=1, chain_len=256, window=5, reseed=3, **los),
        Session(rng, patterns=1, chain_len=2, divider=8, settle=2, window=2,
                reseed=255, **los),
    ]

    for n in range(2):
        name = f"los_random{n}"
        rng = rng_for(name)
        cases[name] = [random_session(rng, launch_shift=bool(rng.integers(0, 4)))
                       for _ in range(10)]

    # For the build whose scan enable does not settle in one cycle: LOS and
    # LOC with S of 0 are refused, LOC with S of 1 or 2 runs
    rng = rng_for("scan_en_slow")
    refused = dict(scan_en_refused=True)
    cases["scan_en_slow"] = [
        Session(rng, patterns=3, chain_len=8, settle=1, window=1, reseed=1,
                launch_shift=True, **refused),
        Session(rng, patterns=3, chain_len=8, settle=0, window=1, reseed=1,
                **refused),
        Session(rng, patterns=4, chain_len=8, settle=1, window=2, reseed=1),
        Session(rng, patterns=3, chain_len=8, settle=2, window=1, reseed=1,
                launch_shift=True, **refused),
        Session(rng, patterns=3, chain_len=32, settle=0, window=1, reseed=1,
                **refused),
        Session(rng, patterns=4, chain_len=32, divider=2, settle=2, window=1,
                reseed=2, window_reset=True),
        Session(rng, patterns=3, chain_len=8, settle=0, window=1, reseed=1,
                launch_shift=True, **refused),
        Session(rng, patterns=3, chain_len=8, settle=1, window=3, reseed=1),
    ]


# ============================================================================
# Failing-chain capture cases
# ============================================================================


def observed_chains(session):
    return [int(c) for c in np.flatnonzero(session.static_mask == 0)]


def error_pulse(rng, length):
    """First, last or any pulse of a phase. In LOS the last is the launch."""
    choice = int(rng.integers(0, 3))
    if choice == 0:
        return 0
    if choice == 1:
        return length - 1
    return int(rng.integers(0, length))


def random_errors(rng, session):
    """Scan-out errors for windows of one pattern: most patterns get one,
    some get two on one chain, which the parity does not see. A few land in
    phase 0 or on a masked chain, where nothing is seen."""
    cfg = session.cfg
    length = cfg.chain_len
    chains = observed_chains(session)
    masked = [int(c) for c in np.flatnonzero(session.static_mask)]
    errors = []
    for phase in range(1, cfg.patterns + 1):
        draw = rng.random()
        if draw < 0.6:
            errors.append((phase, error_pulse(rng, length), int(rng.choice(chains))))
        elif draw < 0.8 and length >= 2:
            chain = int(rng.choice(chains))
            first, second = rng.choice(length, size=2, replace=False)
            errors += [(phase, int(first), chain), (phase, int(second), chain)]
            errors.append((phase, error_pulse(rng, length), int(rng.choice(chains))))
        if masked and rng.random() < 0.2:
            errors.append((phase, error_pulse(rng, length), int(rng.choice(masked))))
    if rng.random() < 0.3:
        errors.append((0, error_pulse(rng, length), int(rng.choice(chains))))
    return errors


def window_errors(rng, session, windows):
    """Errors in the chosen windows only. A chain hit in the last pattern of
    one window and the first of the next shows in both, because the parity
    restarts at each window."""
    cfg = session.cfg
    length = cfg.chain_len
    chains = observed_chains(session)
    errors = []
    for w in windows:
        first = w * cfg.window
        last = cfg.window_last_pattern(w)
        pattern = int(rng.integers(first, last + 1))
        errors.append((pattern + 1, error_pulse(rng, length), int(rng.choice(chains))))
        if last > first:
            chain = int(rng.choice(chains))
            errors += [(first + 1, error_pulse(rng, length), chain),
                       (last + 1, error_pulse(rng, length), chain)]
        if w + 1 < cfg.num_windows:
            chain = int(rng.choice(chains))
            errors += [(last + 1, length - 1, chain), (last + 2, 0, chain)]
    return errors


def every_pattern_errors(rng, session):
    """One error in every pattern, on a chain that no mask hides."""
    cfg = session.cfg
    chains = observed_chains(session)
    return [(phase, error_pulse(rng, cfg.chain_len), int(rng.choice(chains)))
            for phase in range(1, cfg.patterns + 1)]


def chain_session(rng, errors="random", windows=(), **shape):
    session = Session(rng, chain=True, **shape)
    if errors == "random":
        session.scan_errors = random_errors(rng, session)
    elif errors == "windows":
        session.scan_errors = window_errors(rng, session, windows)
    elif errors == "every":
        session.scan_errors = every_pattern_errors(rng, session)
    return session


def held_session(rng, hold, **shape):
    """Chain session whose first two windows fail, so that the chain buffer
    fills while the bench withholds the removes."""
    session = chain_session(rng, errors="every", zero_mask_seed=True,
                            chain_hold=hold, **shape)
    session.evaluate(TABLES)
    if [e[0] for e in session.entries[:2]] != [0, 1]:
        raise RuntimeError(f"held session: windows 0 and 1 do not both fail: "
                           f"{[e[0] for e in session.entries]}")
    return session


def chain_timing_case(rng, length, launch_shift):
    sessions = []
    for divider in range(1, 9):
        for settle in range(3):
            if length > 32:
                shape = dict(patterns=2, reseed=1)
            else:
                shape = dict(patterns=4, reseed=2)
            sessions.append(chain_session(
                rng, chain_len=length, divider=divider, settle=settle, window=1,
                window_reset=bool((divider + settle) & 1),
                static_masked=int(rng.integers(0, 4)),
                zero_mask_seed=bool(rng.integers(0, 4) == 0),
                launch_shift=launch_shift, **shape))
    return sessions


def chain_parity_case(rng, launch_shift):
    """Every L, D and S of the timing cases with windows of one pattern,
    between sessions with capture off whose fail entries carry no vector."""
    mode = dict(launch_shift=launch_shift)
    sessions = [Session(rng, patterns=4, chain_len=31, window=1, reseed=1,
                        window_reset=True, chain_zero=True, **mode)]
    sessions[0].scan_errors = random_errors(rng, sessions[0])
    for length in (1, 2, 31, 32, 256):
        sessions += chain_timing_case(rng, length, launch_shift)
    sessions.append(chain_session(rng, errors=None, patterns=4, chain_len=32,
                                  window=1, reseed=1, **mode))
    last = Session(rng, patterns=6, chain_len=8, divider=2, settle=1, window=1,
                   reseed=2, chain_zero=True, **mode)
    last.scan_errors = random_errors(rng, last)
    sessions.append(last)
    return sessions


def chain_cases(cases, rng_for):
    cases["chain_loc"] = chain_parity_case(rng_for("chain_loc"), False)
    cases["chain_los"] = chain_parity_case(rng_for("chain_los"), True)

    # Windows of several patterns in both window modes. In cumulative mode
    # the windows after the first failing one fail with the fault-free parity.
    rng = rng_for("chain_windows")
    sessions = []
    for launch_shift in (False, True):
        mode = dict(launch_shift=launch_shift)
        for window_reset in (False, True):
            sessions += [
                chain_session(rng, errors="windows", windows=(1,), patterns=7,
                              chain_len=31, window=3, reseed=2,
                              window_reset=window_reset, codes=window_reset,
                              **mode),
                chain_session(rng, errors="windows", windows=(0, 2), patterns=6,
                              chain_len=32, divider=2, settle=1, window=2,
                              reseed=3, window_reset=window_reset, **mode),
                chain_session(rng, errors="windows", windows=(2,), patterns=9,
                              chain_len=8, settle=0, window=4, reseed=1,
                              window_reset=window_reset, **mode),
                chain_session(rng, errors="windows", windows=(0, 1, 2),
                              patterns=8, chain_len=1, settle=2, window=3,
                              reseed=4, window_reset=window_reset, **mode),
            ]
        sessions += [
            chain_session(rng, errors="windows", windows=(0,), patterns=5,
                          chain_len=2, window=100, reseed=9, **mode),
            chain_session(rng, errors="random", patterns=6, chain_len=31,
                          window=2, reseed=2, xprone=12, window_reset=True,
                          **mode),
            chain_session(rng, errors="windows", windows=(1, 2), patterns=6,
                          chain_len=16, window=2, reseed=1, static_masked=40,
                          zero_mask_seed=True, **mode),
            fault_session(rng, lambda s: s.failed >= 2, patterns=8,
                          chain_len=31, window=2, reseed=2, window_reset=True,
                          chain=True, **mode),
        ]
    cases["chain_windows"] = sessions

    # The bench withholds the removes until the chain buffer is full and the
    # sequencer waits, then drains as software would
    rng = rng_for("chain_full")
    cases["chain_full"] = [
        held_session(rng, 1500, patterns=10, chain_len=31, window=1, reseed=2),
        held_session(rng, 1500, patterns=10, chain_len=32, settle=0, window=1,
                     reseed=1, launch_shift=True),
        held_session(rng, 800, patterns=8, chain_len=8, divider=2, settle=2,
                     window=1, reseed=1, window_reset=True, launch_shift=True),
        held_session(rng, 1000, patterns=12, chain_len=16, settle=1, window=2,
                     reseed=3),
        held_session(rng, 600, patterns=6, chain_len=2, settle=0, window=1,
                     reseed=1, window_reset=True, launch_shift=True),
        chain_session(rng, patterns=6, chain_len=31, window=1, reseed=2),
    ]

    # Aborts with entries left in the chain buffer, each followed by a
    # session that must show none of them
    rng = rng_for("chain_after_abort")
    aborted = dict(abort_in_hold=True)
    failing_off = Session(rng, patterns=5, chain_len=31, window=1, reseed=1,
                          window_reset=True, chain_zero=True, iso_hold=True)
    failing_off.scan_errors = random_errors(rng, failing_off)
    cases["chain_after_abort"] = [
        held_session(rng, 600, patterns=10, chain_len=31, window=1, reseed=2,
                     abort_removes=1, **aborted),
        chain_session(rng, errors="windows", windows=(0, 2, 3), patterns=6,
                      chain_len=31, window=1, reseed=2, iso_hold=True),
        held_session(rng, 600, patterns=10, chain_len=32, settle=0, window=1,
                     reseed=1, launch_shift=True, **aborted),
        chain_session(rng, errors="every", patterns=6, chain_len=32, settle=0,
                      window=1, reseed=1, launch_shift=True, iso_hold=True),
        held_session(rng, 600, patterns=8, chain_len=8, window=1, reseed=1,
                     **aborted),
        failing_off,
        held_session(rng, 600, patterns=8, chain_len=8, window=1, reseed=1,
                     abort_removes=2, **aborted),
        chain_session(rng, patterns=6, chain_len=31, window=1, reseed=2),
    ]


# ============================================================================
# Main
# ============================================================================


def chain_summary(session):
    if not session.chain:
        return f" errors={len(session.scan_errors)}" if session.scan_errors else ""
    flagged = []
    for window, _, _ in session.entries:
        diff = session.bad_parity[window] ^ session.good_parity[window]
        flagged.append([int(c) for c in np.flatnonzero(diff)])
    return (f" chain errors={len(session.scan_errors)} hold={session.chain_hold} "
            f"flagged={flagged}")


def write_case(folder, name, sessions):
    words = [CASE_MAGIC, len(sessions)]
    for session in sessions:
        session.evaluate(TABLES)
        words += session.words()
    with open(os.path.join(folder, f"{name}.hex"), "w", encoding="ascii") as out:
        for word in words:
            out.write(f"{word & 0xFFFF_FFFF:08x}\n")
    with open(os.path.join(folder, f"{name}.txt"), "w", encoding="ascii") as out:
        for n, session in enumerate(sessions):
            cfg = session.cfg
            out.write(
                f"session {n}: {'LOS' if session.launch_shift else 'LOC'} "
                f"P={cfg.patterns} L={cfg.chain_len} "
                f"D={cfg.divider} S={cfg.settle} W={cfg.window} R={cfg.reseed} "
                f"reset={int(cfg.window_reset)} stuck={session.stuck} "
                f"late={session.late_seed} late_golden={session.late_golden} "
                f"failed={session.failed} "
                f"overflow={int(session.overflow)} "
                f"logged={[e[0] for e in session.entries]}"
                f"{chain_summary(session)}\n")
    return len(words)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--tables", default=None)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    global TABLES
    TABLES = m.load_tables(args.tables)
    os.makedirs(args.folder, exist_ok=True)
    for name, sessions in build_cases().items():
        if args.only and args.only != name:
            continue
        count = write_case(args.folder, name, sessions)
        print(f"{name}: {len(sessions)} sessions, {count} words")


TABLES = None

if __name__ == "__main__":
    main()
