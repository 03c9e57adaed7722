# ============================================================================
# jlb_model.py
# Reference model of the domain datapath
# ============================================================================

import json
import os
from dataclasses import dataclass

import numpy as np

# ============================================================================
# Constants
# ============================================================================

NUM_CHAINS = 512
PRPG_W = 64
MASK_PRPG_W = 32
COMP_W = 64
MISR_W = 64
FAIL_FIFO_DEPTH = 8

PRPG_MASK = (1 << PRPG_W) - 1
MASK_PRPG_MASK = (1 << MASK_PRPG_W) - 1
MISR_MASK = (1 << MISR_W) - 1

MISR_POLY = 0x1B               # x^64 + x^4 + x^3 + x + 1
MASK_PRPG_POLY = 0x0040_0007   # x^32 + x^22 + x^2 + x + 1

CRC_POLY = 0x1021
CRC_INIT = 0xFFFF

TABLES_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)),
                           "jlb_tables.json")


# ============================================================================
# Tables
# ============================================================================

@dataclass
class Tables:
    prpg_feedback: list          # [(i, j)]: next r[i] ^= r[j]
    phase_shifter: np.ndarray    # (512, 3) PRPG stages
    compactor: np.ndarray        # (512, 3) compactor outputs
    mask_expander: np.ndarray    # (512, 3) mask PRPG stages

    def __post_init__(self):
        self.phase_shifter = np.asarray(self.phase_shifter, dtype=np.int64)
        self.compactor = np.asarray(self.compactor, dtype=np.int64)
        self.mask_expander = np.asarray(self.mask_expander, dtype=np.int64)
        self.prpg_feedback = [(int(i), int(j)) for i, j in self.prpg_feedback]

        # feedback grouped by source stage
        masks = {}
        for i, j in self.prpg_feedback:
            masks[j] = masks.get(j, 0) ^ (1 << i)
        self._feedback_masks = sorted(masks.items())

        # chains of every compactor output, padded with a constant-zero chain
        members = [[] for _ in range(COMP_W)]
        for c in range(NUM_CHAINS):
            for j in self.compactor[c]:
                members[int(j)].append(c)
        width = max(len(chains) for chains in members)
        self.compactor_members = np.full((COMP_W, width), NUM_CHAINS,
                                         dtype=np.int64)
        for j, chains in enumerate(members):
            self.compactor_members[j, :len(chains)] = chains


def _pick(data, *names):
    lowered = {k.lower(): v for k, v in data.items()}
    for name in names:
        if name.lower() in lowered:
            return lowered[name.lower()]
    raise KeyError(f"tables: none of {names} found")


def tables_from_dict(data):
    feedback = _pick(data, "PrpgFeedback", "prpg_feedback")
    if isinstance(feedback, dict):
        feedback = feedback.get("pairs", feedback.get("feedback"))
    return Tables(
        prpg_feedback=[tuple(pair) for pair in feedback],
        phase_shifter=_pick(data, "PhaseShifterTaps", "phase_shifter_taps"),
        compactor=_pick(data, "CompactorColumns", "compactor_columns"),
        mask_expander=_pick(data, "MaskExpanderTaps", "mask_expander_taps"),
    )


def load_tables(path=None):
    with open(path or TABLES_FILE, encoding="ascii") as handle:
        return tables_from_dict(json.load(handle))


# ============================================================================
# Session configuration
# ============================================================================

@dataclass
class SessionCfg:
    patterns: int
    chain_len: int
    divider: int = 1
    settle: int = 0
    window: int = 1
    reseed: int = 1
    window_reset: bool = False
    launch_shift: bool = False

    @property
    def num_seeds(self):
        return -(-self.patterns // self.reseed)

    @property
    def num_windows(self):
        return -(-self.patterns // self.window)

    def window_last_pattern(self, window_index):
        return min((window_index + 1) * self.window, self.patterns) - 1


def pattern_cycles(cfg):
    if cfg.launch_shift:
        return (cfg.chain_len - 1) * cfg.divider + 2 + cfg.settle
    return cfg.chain_len * cfg.divider + 2 + 2 * cfg.settle


def launch_delayed(cfg):
    """True when a LOC launch edge follows the last shift edge by one cycle."""
    return not cfg.launch_shift and cfg.divider + cfg.settle == 1


# ============================================================================
# Bit helpers
# ============================================================================

def int_to_bits(values, width):
    """Unpack integers to an (N, width) uint8 array, bit 0 first."""
    values = [int(v) for v in values]
    words = (width + 63) // 64
    packed = np.zeros((len(values), words), dtype=np.uint64)
    for n, v in enumerate(values):
        for w in range(words):
            packed[n, w] = (v >> (64 * w)) & 0xFFFF_FFFF_FFFF_FFFF
    bits = np.unpackbits(packed.view(np.uint8), axis=1, bitorder="little")
    return bits[:, :width].astype(np.uint8)


def bits_to_int(bits):
    """Pack a 1-D 0/1 array, bit 0 first, to an integer."""
    packed = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little")
    return int.from_bytes(packed.tobytes(), "little")


def bits_to_ints(bits):
    """Pack each row of an (N, W) 0/1 array to an integer."""
    packed = np.packbits(np.asarray(bits, dtype=np.uint8), axis=1,
                         bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


# ============================================================================
# PRPG and phase shifter
# ============================================================================

def prpg_step(t, state):
    rotated = ((state << 1) | (state >> (PRPG_W - 1))) & PRPG_MASK
    for j, mask in t._feedback_masks:
        if (state >> j) & 1:
            rotated ^= mask
    return rotated


def prpg_matrix(t):
    """Transition matrix as a list of row masks: next bit i = parity(row & s)."""
    rows = [1 << ((i + PRPG_W - 1) % PRPG_W) for i in range(PRPG_W)]
    for i, j in t.prpg_feedback:
        rows[i] ^= 1 << j
    return rows


def phase_shift(t, state_bits):
    """(N, 64) PRPG states to (N, 512) chain bits."""
    taps = t.phase_shifter
    return (state_bits[:, taps[:, 0]] ^ state_bits[:, taps[:, 1]]
            ^ state_bits[:, taps[:, 2]])


def prpg_states(t, cfg, seeds):
    """PRPG state at every shift pulse, (P+1) lists of L integers."""
    phases = []
    state = 0
    for p in range(cfg.patterns + 1):
        if p < cfg.patterns and p % cfg.reseed == 0:
            state = int(seeds[p // cfg.reseed][0]) & PRPG_MASK
        phase = []
        for _ in range(cfg.chain_len):
            phase.append(state)
            state = prpg_step(t, state)
        phases.append(phase)
    return phases


def scan_in_bits(t, cfg, seeds):
    if len(seeds) < cfg.num_seeds:
        raise ValueError("fewer seeds than ceil(P/R)")
    states = prpg_states(t, cfg, seeds)
    flat = [s for phase in states for s in phase]
    chain_bits = phase_shift(t, int_to_bits(flat, PRPG_W))
    return chain_bits.reshape(cfg.patterns + 1, cfg.chain_len,
                              NUM_CHAINS).astype(np.uint8)


def loaded_state(bits_p, chain_len):
    """Flop f[c][i] after the shift phase whose scan-in bits are bits_p."""
    bits_p = np.asarray(bits_p, dtype=np.uint8)
    return np.ascontiguousarray(bits_p[::-1, :].T[:, :chain_len])


# ============================================================================
# Masking and compaction
# ============================================================================

def mask_prpg_step(state):
    feedback = MASK_PRPG_POLY if (state >> (MASK_PRPG_W - 1)) & 1 else 0
    return ((state << 1) & MASK_PRPG_MASK) ^ feedback


def expand_mask(t, mask_bits):
    """(N, 32) mask PRPG states to (N, 512) chain mask bits, 1 = masked."""
    taps = t.mask_expander
    return (mask_bits[:, taps[:, 0]] ^ mask_bits[:, taps[:, 1]]
            ^ mask_bits[:, taps[:, 2]])


def compact(t, observed):
    """(N, 512) observed chain bits to (N, 64) compactor outputs."""
    observed = np.asarray(observed, dtype=np.uint8)
    padded = np.concatenate(
        [observed, np.zeros((observed.shape[0], 1), dtype=np.uint8)], axis=1)
    return np.bitwise_xor.reduce(padded[:, t.compactor_members], axis=2)


def misr_step(misr, comp):
    feedback = MISR_POLY if (misr >> (MISR_W - 1)) & 1 else 0
    return (((misr << 1) & MISR_MASK) ^ feedback ^ comp) & MISR_MASK


def misr_run(misr, comps):
    for comp in comps:
        misr = misr_step(misr, comp)
    return misr


def unload_mask_states(cfg, seeds, pattern, state):
    """Mask PRPG states for the L unload pulses of one pattern."""
    if pattern % cfg.reseed == 0:
        state = int(seeds[pattern // cfg.reseed][1]) & MASK_PRPG_MASK
    states = []
    for _ in range(cfg.chain_len):
        states.append(state)
        state = mask_prpg_step(state)
    return states, state


def observed_unloads(t, cfg, seeds, static_mask, responses):
    """Scan-out bits the compactor sees, (L, 512) per pattern in unload order."""
    length = cfg.chain_len
    static_mask = np.asarray(static_mask, dtype=np.uint8).reshape(NUM_CHAINS)
    responses = np.asarray(responses, dtype=np.uint8)
    if responses.shape != (cfg.patterns, NUM_CHAINS, length):
        raise ValueError(f"responses shape {responses.shape}")

    mask_state = 0
    for p in range(cfg.patterns):
        states, mask_state = unload_mask_states(cfg, seeds, p, mask_state)
        expander = expand_mask(t, int_to_bits(states, MASK_PRPG_W))
        unload = responses[p][:, ::-1].T
        yield unload & (1 - static_mask)[None, :] & (1 - expander)


def compactor_stream(t, cfg, seeds, static_mask, responses):
    """Compactor output of every unload pulse, (P, L) integers."""
    return [bits_to_ints(compact(t, observed))
            for observed in observed_unloads(t, cfg, seeds, static_mask, responses)]


# ============================================================================
# Session
# ============================================================================

def signatures_from_stream(cfg, stream):
    snapshots = []
    misr = 0
    for p in range(cfg.patterns):
        misr = misr_run(misr, stream[p])
        window_index = p // cfg.window
        if p == cfg.window_last_pattern(window_index):
            snapshots.append(misr)
            if cfg.window_reset:
                misr = 0
    return snapshots


def run_session(t, cfg, seeds, static_mask, responses):
    stream = compactor_stream(t, cfg, seeds, static_mask, responses)
    return signatures_from_stream(cfg, stream)


def fail_log(snapshots, goldens, depth=FAIL_FIFO_DEPTH, cfg=None):
    """First failing windows as logged by the fail FIFO.

    The last pattern of window w is taken from cfg; without cfg the windows
    are assumed to be one pattern long, as in a diagnosis session.
    """
    entries = []
    failed = 0
    for w, (snapshot, golden) in enumerate(zip(snapshots, goldens)):
        if int(snapshot) == int(golden):
            continue
        failed += 1
        if failed <= depth:
            last = cfg.window_last_pattern(w) if cfg is not None else w
            entries.append((w, last, int(snapshot)))
    return entries, failed > depth, failed


# ============================================================================
# Chain parities
# ============================================================================

def chain_parities(t, cfg, seeds, static_mask, responses):
    """Parity of every chain's observed unload bits per window, (windows, 512).

    The parity restarts at every window in both window modes.
    """
    parities = np.zeros((cfg.num_windows, NUM_CHAINS), dtype=np.uint8)
    for p, observed in enumerate(observed_unloads(t, cfg, seeds, static_mask, responses)):
        parities[p // cfg.window] ^= np.bitwise_xor.reduce(observed, axis=0)
    return parities


def chain_words(parity):
    """512 chain bits to the eight 64-bit beats of a chain table entry."""
    packed = np.packbits(np.asarray(parity, dtype=np.uint8), bitorder="little")
    return [int.from_bytes(packed[8 * k:8 * k + 8].tobytes(), "little") for k in range(8)]


def failing_chains(good, bad):
    """Failing-chain vectors of the windows, bit c set where chain c's parity differs."""
    return np.asarray(good, dtype=np.uint8) ^ np.asarray(bad, dtype=np.uint8)


# ============================================================================
# CRC-16
# ============================================================================

def crc16_update(crc, value, bits):
    for n in range(bits - 1, -1, -1):
        feedback = ((crc >> 15) ^ (value >> n)) & 1
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def crc16(words, trailer_hi):
    crc = CRC_INIT
    for word in words:
        crc = crc16_update(crc, int(word) & 0xFFFF_FFFF, 32)
    return crc16_update(crc, int(trailer_hi) & 0xFFFF, 16)
