#!/usr/bin/env python3
# ============================================================================
# test_model.py
# Self-checks of the datapath reference model
# ============================================================================

import argparse
import os
import random
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_model as m  # noqa: E402
import top_diag  # noqa: E402,F401  (top_gen and top_diag import each other)
import top_gen as gen  # noqa: E402

# ============================================================================
# Small stand-in tables
# ============================================================================


def fake_tables(seed=1):
    rng = random.Random(seed)

    # ring generator as a plain Galois register of x^64 + x^4 + x^3 + x + 1
    feedback = [(1, 63), (3, 63), (4, 63)]
    phase = [rng.sample(range(m.PRPG_W), 3) for _ in range(m.NUM_CHAINS)]

    # eight groups of 64 chains, each output used three times per group
    while True:
        columns = []
        for _group in range(8):
            a, b = rng.sample(range(1, 64), 2)
            for r in range(64):
                columns.append([r, (r + a) % 64, (r + b) % 64])
        if len({frozenset(col) for col in columns}) == m.NUM_CHAINS and all(
                len(set(col)) == 3 for col in columns):
            break

    triples = set()
    while len(triples) < m.NUM_CHAINS:
        triples.add(tuple(sorted(rng.sample(range(m.MASK_PRPG_W), 3))))
    expander = [list(x) for x in sorted(triples)]
    rng.shuffle(expander)
    return m.Tables(feedback, phase, columns, expander)


# ============================================================================
# GF(2) matrix order
# ============================================================================


def mat_mul(a, b):
    out = []
    for row in a:
        acc = 0
        j = 0
        while row:
            if row & 1:
                acc ^= b[j]
            row >>= 1
            j += 1
        out.append(acc)
    return out


def mat_pow(a, exponent):
    result = [1 << i for i in range(len(a))]
    base = a
    while exponent:
        if exponent & 1:
            result = mat_mul(result, base)
        base = mat_mul(base, base)
        exponent >>= 1
    return result


def has_full_order(rows, factors):
    """True when the register's transition matrix has order 2^n - 1."""
    n = len(rows)
    order = (1 << n) - 1
    identity = [1 << i for i in range(n)]
    if mat_pow(rows, order) != identity:
        return False
    return all(mat_pow(rows, order // q) != identity for q in factors)


FACTORS_64 = [3, 5, 17, 257, 641, 65537, 6700417]
FACTORS_32 = [3, 5, 17, 257, 65537]


def galois_rows(width, poly):
    rows = []
    for i in range(width):
        row = (1 << (i - 1)) if i else 0
        if (poly >> i) & 1:
            row |= 1 << (width - 1)
        rows.append(row)
    return rows


# ============================================================================
# Checks
# ============================================================================

CHECKS = []


def check(func):
    CHECKS.append(func)
    return func


def random_responses(rng, cfg):
    return rng.integers(0, 2, size=(cfg.patterns, m.NUM_CHAINS, cfg.chain_len),
                        dtype=np.uint8)


def random_seeds(rng, count, zero_mask=False):
    return [(int(rng.integers(1, 2**63)) * 2 + 1,
             0 if zero_mask else int(rng.integers(1, 2**32)))
            for _ in range(count)]


@check
def table_shape(t):
    assert t.phase_shifter.shape == (512, 3)
    assert t.compactor.shape == (512, 3)
    assert t.mask_expander.shape == (512, 3)
    for table in (t.phase_shifter, t.compactor, t.mask_expander):
        assert all(len(set(row)) == 3 for row in table.tolist())
    counts = np.bincount(t.compactor.ravel(), minlength=64)
    assert (counts == 24).all(), counts
    assert len({frozenset(r) for r in t.compactor.tolist()}) == 512
    assert len({frozenset(r) for r in t.mask_expander.tolist()}) == 512
    assert t.mask_expander.max() < 32 and t.phase_shifter.max() < 64


@check
def compactor_single_double(t):
    eye = np.eye(512, dtype=np.uint8)
    single = m.compact(t, eye)
    assert single.any(axis=1).all(), "single-chain error masked"
    cases = 512
    for a in range(511):
        errors = eye[a + 1:].copy()
        errors[:, a] ^= 1
        out = m.compact(t, errors)
        bad = np.flatnonzero(~out.any(axis=1))
        assert bad.size == 0, f"chains {a} and {a + 1 + bad[0]} cancel"
        cases += errors.shape[0]
    assert cases == 512 + 512 * 511 // 2


@check
def compactor_is_xor_of_columns(t):
    rng = np.random.default_rng(3)
    observed = rng.integers(0, 2, size=(16, 512), dtype=np.uint8)
    out = m.compact(t, observed)
    for n in range(16):
        expect = np.zeros(64, dtype=np.uint8)
        for c in np.flatnonzero(observed[n]):
            for j in t.compactor[c]:
                expect[j] ^= 1
        assert (out[n] == expect).all()


@check
def misr_linearity(t):
    rng = np.random.default_rng(5)
    for _ in range(20):
        count = int(rng.integers(1, 600))
        good = [int(x) for x in rng.integers(0, 2**63, size=count)]
        error = [int(x) << int(rng.integers(0, 2))
                 for x in rng.integers(0, 2**63, size=count)]
        start = int(rng.integers(0, 2**63))
        both = [g ^ e for g, e in zip(good, error)]
        assert m.misr_run(start, both) == (m.misr_run(start, good)
                                           ^ m.misr_run(0, error))


@check
def misr_session_linearity(t):
    rng = np.random.default_rng(6)
    cfg = m.SessionCfg(patterns=5, chain_len=7, window=2, reseed=2)
    seeds = random_seeds(rng, cfg.num_seeds)
    mask = np.zeros(512, dtype=np.uint8)
    good = random_responses(rng, cfg)
    error = (rng.random(good.shape) < 0.01).astype(np.uint8)
    s_good = m.run_session(t, cfg, seeds, mask, good)
    s_err = m.run_session(t, cfg, seeds, mask, error)
    s_both = m.run_session(t, cfg, seeds, mask, good ^ error)
    assert s_both == [a ^ b for a, b in zip(s_good, s_err)]


@check
def misr_polynomial(t):
    assert has_full_order(galois_rows(64, (1 << 64) | m.MISR_POLY),
                          FACTORS_64), "MISR polynomial not primitive"
    state = 1
    for n in range(64):
        state = m.misr_step(state, 0)
    assert state == m.MISR_POLY


@check
def prpg_period(t):
    rng = np.random.default_rng(7)
    for _ in range(4):
        state = int(rng.integers(1, 2**63))
        seen = {state}
        for _step in range(4000):
            state = m.prpg_step(t, state)
            assert state != 0, "PRPG reached zero"
            assert state not in seen, "PRPG state repeated"
            seen.add(state)
    assert m.prpg_step(t, 0) == 0
    assert has_full_order(m.prpg_matrix(t), FACTORS_64), "PRPG not maximal"


@check
def prpg_ring_form(t):
    rng = np.random.default_rng(8)
    for _ in range(50):
        state = int(rng.integers(0, 2**63)) | (int(rng.integers(0, 2)) << 63)
        bits = [(state >> i) & 1 for i in range(64)]
        expect = [bits[(i + 63) % 64] for i in range(64)]
        for i, j in t.prpg_feedback:
            expect[i] ^= bits[j]
        assert m.prpg_step(t, state) == sum(b << i for i, b in enumerate(expect))


@check
def mask_prpg(t):
    assert has_full_order(galois_rows(32, (1 << 32) | m.MASK_PRPG_POLY),
                          FACTORS_32), "mask polynomial not primitive"
    assert m.mask_prpg_step(0) == 0
    assert m.mask_prpg_step(0x8000_0000) == 0x0040_0007
    assert m.mask_prpg_step(0x1234_5678) == 0x2468_ACF0


@check
def phase_shifter_taps(t):
    rng = np.random.default_rng(9)
    states = [int(x) for x in rng.integers(0, 2**63, size=8)]
    out = m.phase_shift(t, m.int_to_bits(states, 64))
    for n, s in enumerate(states):
        for c in range(512):
            a, b, d = t.phase_shifter[c]
            assert out[n, c] == ((s >> a) ^ (s >> b) ^ (s >> d)) & 1


@check
def scan_in_timing(t):
    rng = np.random.default_rng(10)
    cfg = m.SessionCfg(patterns=5, chain_len=3, reseed=2)
    seeds = random_seeds(rng, cfg.num_seeds)
    bits = m.scan_in_bits(t, cfg, seeds)
    assert bits.shape == (6, 3, 512)
    state = None
    for p in range(6):
        if p < 5 and p % 2 == 0:
            state = seeds[p // 2][0]
        for k in range(3):
            expect = m.phase_shift(t, m.int_to_bits([state], 64))[0]
            assert (bits[p, k] == expect).all(), (p, k)
            state = m.prpg_step(t, state)
    loaded = m.loaded_state(bits[1], 3)
    assert loaded.shape == (512, 3)
    assert (loaded[:, 2] == bits[1, 0]).all() and (loaded[:, 0] == bits[1, 2]).all()


def reference_session(t, cfg, seeds, static_mask, responses):
    """Pulse-by-pulse session written out separately from the model."""
    misr = 0
    mask_state = 0
    snapshots = []
    for p in range(cfg.patterns):
        if p % cfg.reseed == 0:
            mask_state = seeds[p // cfg.reseed][1]
        for k in range(cfg.chain_len):
            comp = 0
            for c in range(512):
                a, b, d = t.mask_expander[c]
                dynamic = ((mask_state >> a) ^ (mask_state >> b)
                           ^ (mask_state >> d)) & 1
                if static_mask[c] or dynamic:
                    continue
                if responses[p, c, cfg.chain_len - 1 - k]:
                    for j in t.compactor[c]:
                        comp ^= 1 << int(j)
            misr = m.misr_step(misr, comp)
            mask_state = m.mask_prpg_step(mask_state)
        if p == min((p // cfg.window + 1) * cfg.window, cfg.patterns) - 1:
            snapshots.append(misr)
            if cfg.window_reset:
                misr = 0
    return snapshots


@check
def session_against_reference(t):
    rng = np.random.default_rng(11)
    cases = [
        m.SessionCfg(patterns=4, chain_len=3, window=3, reseed=2),
        m.SessionCfg(patterns=4, chain_len=3, window=3, reseed=3,
                     window_reset=True),
        m.SessionCfg(patterns=1, chain_len=5, window=1, reseed=1),
        m.SessionCfg(patterns=3, chain_len=2, window=7, reseed=9),
    ]
    for cfg in cases:
        seeds = random_seeds(rng, cfg.num_seeds)
        mask = (rng.random(512) < 0.1).astype(np.uint8)
        responses = random_responses(rng, cfg)
        got = m.run_session(t, cfg, seeds, mask, responses)
        assert got == reference_session(t, cfg, seeds, mask, responses), cfg


@check
def windows_last_boundary(t):
    # P = 7, W = 3: windows end at patterns 2, 5 and 6 (the last is short)
    rng = np.random.default_rng(12)
    cfg = m.SessionCfg(patterns=7, chain_len=4, window=3, reseed=1)
    seeds = random_seeds(rng, cfg.num_seeds)
    mask = np.zeros(512, dtype=np.uint8)
    resp = random_responses(rng, cfg)
    stream = m.compactor_stream(t, cfg, seeds, mask, resp)
    snaps = m.run_session(t, cfg, seeds, mask, resp)
    assert len(snaps) == 3 and cfg.num_windows == 3
    assert [cfg.window_last_pattern(w) for w in range(3)] == [2, 5, 6]
    flat = [x for pattern in stream for x in pattern]
    assert snaps[0] == m.misr_run(0, flat[:12])
    assert snaps[1] == m.misr_run(0, flat[:24])
    assert snaps[2] == m.misr_run(0, flat)

    # P = 6, W = 3: the boundary falls exactly on the last pattern
    cfg = m.SessionCfg(patterns=6, chain_len=4, window=3, reseed=1)
    snaps = m.run_session(t, cfg, seeds, mask, resp[:6])
    assert len(snaps) == 2 and snaps[1] == m.misr_run(0, flat[:24])


@check
def window_longer_than_session(t):
    rng = np.random.default_rng(13)
    cfg = m.SessionCfg(patterns=3, chain_len=5, window=100, reseed=200)
    seeds = random_seeds(rng, cfg.num_seeds)
    assert cfg.num_seeds == 1 and cfg.num_windows == 1
    mask = np.zeros(512, dtype=np.uint8)
    resp = random_responses(rng, cfg)
    snaps = m.run_session(t, cfg, seeds, mask, resp)
    stream = m.compactor_stream(t, cfg, seeds, mask, resp)
    assert snaps == [m.misr_run(0, [x for pattern in stream for x in pattern])]


@check
def single_pattern(t):
    rng = np.random.default_rng(14)
    cfg = m.SessionCfg(patterns=1, chain_len=6, window=1, reseed=1)
    seeds = random_seeds(rng, 1)
    bits = m.scan_in_bits(t, cfg, seeds)
    assert bits.shape == (2, 6, 512)
    resp = random_responses(rng, cfg)
    snaps = m.run_session(t, cfg, seeds, np.zeros(512, np.uint8), resp)
    assert len(snaps) == 1
    assert snaps == reference_session(t, cfg, seeds, np.zeros(512, np.uint8), resp)


@check
def reset_vs_cumulative(t):
    rng = np.random.default_rng(15)
    base = dict(patterns=6, chain_len=3, window=2, reseed=3)
    cum = m.SessionCfg(**base, window_reset=False)
    rst = m.SessionCfg(**base, window_reset=True)
    seeds = random_seeds(rng, cum.num_seeds)
    mask = np.zeros(512, dtype=np.uint8)
    resp = random_responses(rng, cum)
    stream = m.compactor_stream(t, cum, seeds, mask, resp)
    s_cum = m.run_session(t, cum, seeds, mask, resp)
    s_rst = m.run_session(t, rst, seeds, mask, resp)
    assert s_cum[0] == s_rst[0]
    for w in range(3):
        part = [x for pattern in stream[2 * w:2 * w + 2] for x in pattern]
        assert s_rst[w] == m.misr_run(0, part)
        upto = [x for pattern in stream[:2 * w + 2] for x in pattern]
        assert s_cum[w] == m.misr_run(0, upto)
    assert s_cum[1] != s_rst[1]


@check
def masking(t):
    rng = np.random.default_rng(16)
    cfg = m.SessionCfg(patterns=2, chain_len=4, window=1, reseed=1)
    resp = random_responses(rng, cfg)

    # fully masked chains see no error, unmasked chains do
    seeds = random_seeds(rng, 2, zero_mask=True)
    static = np.zeros(512, dtype=np.uint8)
    static[17] = 1
    good = m.run_session(t, cfg, seeds, static, resp)
    bad = resp.copy()
    bad[1, 17, 2] ^= 1
    assert m.run_session(t, cfg, seeds, static, bad) == good
    bad[0, 18, 0] ^= 1
    assert m.run_session(t, cfg, seeds, static, bad)[0] != good[0]

    # a dynamic mask hides exactly the expander's chains at each pulse
    seeds = random_seeds(rng, 2)
    states, _ = m.unload_mask_states(cfg, seeds, 1, 0)
    assert states[0] == seeds[1][1]
    expander = m.expand_mask(t, m.int_to_bits(states, 32))
    masked = np.argwhere(expander == 1)
    assert masked.size
    k, c = masked[0]
    good = m.run_session(t, cfg, seeds, np.zeros(512, np.uint8), resp)
    bad = resp.copy()
    bad[1, c, cfg.chain_len - 1 - k] ^= 1
    assert m.run_session(t, cfg, seeds, np.zeros(512, np.uint8), bad) == good


@check
def fail_log_overflow(t):
    goldens = list(range(20))
    snaps = list(goldens)
    assert m.fail_log(snaps, goldens) == ([], False, 0)
    snaps[3] ^= 1
    snaps[9] ^= 4
    cfg = m.SessionCfg(patterns=40, chain_len=1, window=2)
    assert m.fail_log(snaps, goldens, cfg=cfg) == (
        [(3, 7, 2), (9, 19, 13)], False, 2)
    snaps = [g ^ 0x100 for g in goldens]
    entries, overflow, failed = m.fail_log(snaps, goldens)
    assert overflow and failed == 20 and len(entries) == 8
    assert [e[0] for e in entries] == list(range(8))
    entries, overflow, failed = m.fail_log(snaps[:8], goldens[:8])
    assert not overflow and failed == 8 and len(entries) == 8


def reference_parities(t, cfg, seeds, static_mask, responses):
    """Chain parities written out bit by bit, apart from the model."""
    parities = np.zeros((cfg.num_windows, 512), dtype=np.uint8)
    mask_state = 0
    for p in range(cfg.patterns):
        if p % cfg.reseed == 0:
            mask_state = seeds[p // cfg.reseed][1]
        window = p // cfg.window
        for k in range(cfg.chain_len):
            for c in range(512):
                a, b, d = t.mask_expander[c]
                dynamic = ((mask_state >> a) ^ (mask_state >> b) ^ (mask_state >> d)) & 1
                if not static_mask[c] and not dynamic:
                    parities[window, c] ^= responses[p, c, cfg.chain_len - 1 - k]
            mask_state = m.mask_prpg_step(mask_state)
    return parities


PARITY_SETTINGS = [
    dict(patterns=4, chain_len=3, window=1, reseed=2, window_reset=True),
    dict(patterns=5, chain_len=4, window=2, reseed=3),
    dict(patterns=7, chain_len=2, window=3, reseed=1, window_reset=True),
    dict(patterns=3, chain_len=5, window=9, reseed=9),
    dict(patterns=4, chain_len=3, window=1, reseed=1, launch_shift=True),
]


def parity_inputs(rng, settings):
    cfg = m.SessionCfg(**settings)
    seeds = random_seeds(rng, cfg.num_seeds)
    mask = (rng.random(512) < 0.1).astype(np.uint8)
    return cfg, seeds, mask, random_responses(rng, cfg)


@check
def chain_parity_against_reference(t):
    # Every chain drives three compactor outputs, so the XOR of all outputs
    # of a shift is the XOR of the observed chain bits. The parities must
    # cover exactly the bits the MISR takes.
    rng = np.random.default_rng(41)
    for settings in PARITY_SETTINGS:
        cfg, seeds, mask, responses = parity_inputs(rng, settings)
        got = m.chain_parities(t, cfg, seeds, mask, responses)
        assert got.shape == (cfg.num_windows, 512), settings
        assert (got == reference_parities(t, cfg, seeds, mask, responses)).all(), settings
        assert not got[:, mask == 1].any(), settings

        stream = m.compactor_stream(t, cfg, seeds, mask, responses)
        for w in range(cfg.num_windows):
            total = 0
            for p in range(w * cfg.window, cfg.window_last_pattern(w) + 1):
                for comp in stream[p]:
                    total ^= bin(comp).count("1") & 1
            assert total == int(np.bitwise_xor.reduce(got[w])), (settings, w)


@check
def chain_parity_linearity(t):
    rng = np.random.default_rng(42)
    cfg = m.SessionCfg(patterns=6, chain_len=5, window=2, reseed=3)
    seeds = random_seeds(rng, cfg.num_seeds)
    mask = (rng.random(512) < 0.05).astype(np.uint8)
    good = random_responses(rng, cfg)
    error = (rng.random(good.shape) < 0.02).astype(np.uint8)
    both = m.chain_parities(t, cfg, seeds, mask, good ^ error)
    vectors = m.failing_chains(m.chain_parities(t, cfg, seeds, mask, good), both)
    assert (vectors == m.chain_parities(t, cfg, seeds, mask, error)).all()
    assert vectors.any()


@check
def chain_parity_even_errors(t):
    rng = np.random.default_rng(44)
    cfg = m.SessionCfg(patterns=3, chain_len=6, window=1, reseed=1, window_reset=True)
    seeds = random_seeds(rng, cfg.num_seeds, zero_mask=True)
    mask = np.zeros(512, dtype=np.uint8)
    good = random_responses(rng, cfg)
    bad = good.copy()

    # two errors in chain 10 and one in chain 11 in window 1, three in chain
    # 12 spread over windows 1 and 2
    bad[1, 10, [0, 4]] ^= 1
    bad[1, 11, 2] ^= 1
    bad[1, 12, [1, 5]] ^= 1
    bad[2, 12, 3] ^= 1
    vectors = m.failing_chains(m.chain_parities(t, cfg, seeds, mask, good),
                               m.chain_parities(t, cfg, seeds, mask, bad))
    assert not vectors[0].any()
    assert list(np.flatnonzero(vectors[1])) == [11]
    assert list(np.flatnonzero(vectors[2])) == [12]

    # the two errors of chain 10 still change the window's signature
    only_even = good.copy()
    only_even[1, 10, [0, 4]] ^= 1
    assert m.run_session(t, cfg, seeds, mask, only_even)[1] != \
        m.run_session(t, cfg, seeds, mask, good)[1]


@check
def chain_parity_masked_chains(t):
    rng = np.random.default_rng(45)
    cfg = m.SessionCfg(patterns=2, chain_len=4, window=1, reseed=1, window_reset=True)
    seeds = random_seeds(rng, cfg.num_seeds)
    static = np.zeros(512, dtype=np.uint8)
    static[[30, 142]] = 1
    good = random_responses(rng, cfg)
    table = m.chain_parities(t, cfg, seeds, static, good)
    assert not table[:, [30, 142]].any()

    # errors on the static masked chains and at dynamically masked bits only
    bad = good.copy()
    bad[:, 30, :] ^= 1
    bad[0, 142, 1] ^= 1
    states, _ = m.unload_mask_states(cfg, seeds, 1, 0)
    expander = m.expand_mask(t, m.int_to_bits(states, 32))
    for k, c in np.argwhere(expander == 1)[:40]:
        bad[1, c, cfg.chain_len - 1 - k] ^= 1
    vectors = m.failing_chains(table, m.chain_parities(t, cfg, seeds, static, bad))
    assert not vectors.any()
    assert m.run_session(t, cfg, seeds, static, bad) == m.run_session(t, cfg, seeds, static, good)


@check
def chain_parity_restarts(t):
    # In cumulative mode the signature of window 1 depends on window 0, its
    # parities do not
    rng = np.random.default_rng(46)
    cfg = m.SessionCfg(patterns=4, chain_len=3, window=2, reseed=2)
    seeds = random_seeds(rng, cfg.num_seeds, zero_mask=True)
    mask = np.zeros(512, dtype=np.uint8)
    good = random_responses(rng, cfg)
    bad = good.copy()
    bad[0, 7, 1] ^= 1
    assert m.run_session(t, cfg, seeds, mask, bad)[1] != m.run_session(t, cfg, seeds, mask,
                                                                      good)[1]
    vectors = m.failing_chains(m.chain_parities(t, cfg, seeds, mask, good),
                               m.chain_parities(t, cfg, seeds, mask, bad))
    assert list(np.flatnonzero(vectors[0])) == [7] and not vectors[1].any()
    reset = m.SessionCfg(patterns=4, chain_len=3, window=2, reseed=2, window_reset=True)
    assert (m.chain_parities(t, reset, seeds, mask, bad)
            == m.chain_parities(t, cfg, seeds, mask, bad)).all()


@check
def chain_table_layout(t):
    for chain in (0, 7, 63, 64, 200, 511):
        bits = np.zeros(512, dtype=np.uint8)
        bits[chain] = 1
        words = m.chain_words(bits)
        assert words == [1 << (chain % 64) if k == chain // 64 else 0 for k in range(8)]
        data = b"".join(w.to_bytes(8, "little") for w in words)
        assert data[chain // 8] == 1 << (chain % 8) and sum(data) == data[chain // 8]


@check
def descriptor_chain_fields(t):
    import top_gen_chain as chain_gen
    cfg = m.SessionCfg(patterns=3, chain_len=8, window=1, reseed=1)
    session = gen.Session(2, cfg, [(5, 0)] * 3, np.zeros(512, dtype=np.uint8))
    session.goldens = [1, 2, 3]
    session.chain_table = np.zeros((3, 512), dtype=np.uint8)
    session.chain_table[1, 65] = 1
    image = chain_gen.ChainImage()
    addrs = image.put_tables(session, 0)
    image.put_descriptor(0x800, gen.desc_word0(2, cfg, 1, True), cfg, addrs)
    word0 = image.words[0x800 // 8]
    assert word0 >> 47 & 1 and word0 & ~(1 << 47) == gen.desc_word0(2, cfg, 1, True)
    table = image.words[0x800 // 8 + 5]
    assert table % 64 == 0 and table >> 32 == 0
    assert image.words[(table + 64 + 8) // 8] == 2
    assert (table, table + 3 * 64 - 1, "chains 0") in image.regions

    plain = chain_gen.ChainImage()
    session.chain_table = None
    plain.put_descriptor(0x800, gen.desc_word0(2, cfg, 1, True), cfg, plain.put_tables(session, 0))
    assert plain.words[0x800 // 8] == gen.desc_word0(2, cfg, 1, True)
    assert plain.words[0x800 // 8 + 5] == 0


def crc_bytes_reference(data):
    crc = 0xFFFF
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


@check
def crc16_values(t):
    assert crc_bytes_reference(b"123456789") == 0x29B1
    crc = m.CRC_INIT
    for byte in b"123456789":
        crc = m.crc16_update(crc, byte, 8)
    assert crc == 0x29B1
    rng = random.Random(17)
    for _ in range(50):
        words = [rng.getrandbits(32) for _ in range(rng.randint(1, 18))]
        hi = rng.getrandbits(16)
        data = b"".join(w.to_bytes(4, "big") for w in words) + hi.to_bytes(2, "big")
        assert m.crc16(words, hi) == crc_bytes_reference(data)


@check
def pattern_time(t):
    for length in (1, 2, 31, 32, 256):
        for divider in range(1, 9):
            for settle in range(3):
                cfg = m.SessionCfg(patterns=1, chain_len=length,
                                   divider=divider, settle=settle)
                cycles = m.pattern_cycles(cfg)
                assert cycles == length * divider + 2 + 2 * settle
                assert cycles <= length * divider + 6
                los = m.SessionCfg(patterns=1, chain_len=length, divider=divider,
                                   settle=settle, launch_shift=True)
                cycles = m.pattern_cycles(los)
                assert cycles == (length - 1) * divider + 2 + settle
                assert cycles <= length * divider + 6
    for length, settle, cycles in ((32, 0, 33), (32, 2, 35), (1, 0, 2), (1, 2, 4)):
        los = m.SessionCfg(patterns=1, chain_len=length, settle=settle, launch_shift=True)
        assert m.pattern_cycles(los) == cycles


@check
def descriptor_launch_bit(t):
    for launch_shift in (False, True):
        cfg = m.SessionCfg(patterns=3, chain_len=8, launch_shift=launch_shift)
        word = gen.desc_word0(1, cfg, 2, False)
        assert (word >> 46) & 1 == int(launch_shift)
        assert word & ~(1 << 46) == gen.desc_word0(
            1, m.SessionCfg(patterns=3, chain_len=8), 2, False)


# ============================================================================
# Small plant for the transition fault model
# ============================================================================

SMALL_LEN = 3

# functional gates (name, cell, inputs); qC_I is flop f[I] of chain C
SMALL_GATES = [
    ("n_a", "and2", ("q0_2", "q1_2")),
    ("n_b", "xor2", ("n_a", "q2_0")),
    ("n_c", "or2", ("q3_1", "q0_0")),
    ("n_d", "nand2", ("n_b", "n_c")),
    ("n_e", "mux2", ("n_c", "n_d", "q1_1")),
    ("n_g", "inv", ("n_e",)),
    ("n_h", "nor2", ("n_g", "q2_1")),
    ("n_k", "xnor2", ("n_h", "q3_2")),
    ("n_m", "buf", ("n_k",)),
    ("n_r", "and2", ("random_in[0]", "q4_0")),
    ("n_s", "or2", ("scan_en", "q4_1")),
    ("n_t", "and2", ("n_s", "q4_2")),
    ("n_u", "xor2", ("scan_in[5]", "q4_2")),
    ("n_v", "nand2", ("n_u", "q0_1")),
    ("n_w", "or2", ("q6_1", "q6_0")),
    ("n_x1", "or2", ("q6_0", "scan_en")),
    ("n_x2", "and2", ("q6_1", "n_x1")),
    ("n_x3", "nand2", ("q6_0", "scan_en")),
    ("n_x4", "nand2", ("n_x2", "n_x3")),
    ("n_x5", "and2", ("n_w", "n_x4")),
]

# Flop f[1] of chain 6 has its scan multiplexer merged into the gates, as
# synthesis does: n_x5 is f[0] in shift and f[0] ^ f[1] in function, and n_w
# is masked in shift only by the values of the other gates.
SMALL_MERGED = {"q6_1": "n_x5"}
SMALL_NEXT = {
    "q0_0": "n_d", "q0_1": "n_b", "q0_2": "n_h",
    "q1_0": "n_e", "q1_1": "n_a", "q1_2": "n_m",
    "q2_0": "n_g", "q2_1": "n_k", "q3_0": "n_c",
    "q4_0": "n_r", "q4_1": "n_t", "q4_2": "n_u", "q5_0": "n_v",
}
SMALL_FUNCTIONAL = ["n_a", "n_b", "n_c", "n_d", "n_e", "n_g", "n_h", "n_k", "n_m"]
SMALL_INPUT_FANOUT = ["n_r", "n_s", "n_t", "n_u", "n_v", "n_x1", "n_x2", "n_x3", "n_x4"]
SMALL_SHIFT_EXPOSED = "n_w"

CELL_FUNCTION = {
    "buf": lambda a: a,
    "inv": lambda a: 1 - a,
    "and2": lambda a, b: a & b,
    "nand2": lambda a, b: 1 - (a & b),
    "or2": lambda a, b: a | b,
    "nor2": lambda a, b: 1 - (a | b),
    "xor2": lambda a, b: a ^ b,
    "xnor2": lambda a, b: 1 - (a ^ b),
    "mux2": lambda a, b, select: b if select else a,
}
CELL_PIN_NAMES = {"buf": "A", "inv": "A", "mux2": "ABS"}


def small_flop(chain, index):
    return f"q{chain}_{index}"


def small_netlist():
    """Netlist text of the small plant, in the form the synthesized plant takes."""
    length = SMALL_LEN
    flops = 512 * length
    lines = ["module jlb_plant(clk, scan_en, scan_in, random_in, scan_out);",
             "  input clk;", "  input scan_en;", "  input [511:0] scan_in;",
             f"  input [{4 * length - 1}:0] random_in;", "  output [511:0] scan_out;",
             f"  wire [{flops - 1}:0] state_d;", f"  wire [{flops - 1}:0] state_q;"]
    lines += [f"  wire {name};" for name, _, _ in SMALL_GATES]

    def net(name):
        if name.startswith("q"):
            chain, index = name[1:].split("_")
            return f"state_q[{int(chain) * length + int(index)}]"
        return name

    def cell(kind, instance, pins):
        lines.append(f"  jlb_cell_{kind} {instance} (")
        lines.append(",\n".join(f"    .{pin}({value})" for pin, value in pins))
        lines.append("  );")

    for name, kind, inputs in SMALL_GATES:
        pins = list(zip(CELL_PIN_NAMES.get(kind, "AB"), [net(x) for x in inputs]))
        cell(kind, f"g_{name}", pins + [("Y", name)])
    for chain in range(512):
        for index in range(length):
            k = chain * length + index
            flop = small_flop(chain, index)
            if flop in SMALL_MERGED:
                cell("buf", f"m_{k}", [("A", SMALL_MERGED[flop]), ("Y", f"state_d[{k}]")])
            else:
                functional = net(SMALL_NEXT.get(flop, flop))
                shifted = f"scan_in[{chain}]" if index == 0 else f"state_q[{k - 1}]"
                cell("mux2", f"m_{k}", [("A", functional), ("B", shifted), ("S", "scan_en"),
                                        ("Y", f"state_d[{k}]")])
            cell("dff", f"f_{k}", [("CK", "clk"), ("D", f"state_d[{k}]"), ("Q", f"state_q[{k}]")])
        lines.append(f"  assign scan_out[{chain}] = state_q[{chain * length + length - 1}];")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def session_cycles(cfg):
    """(clk_en, scan_en, shift pulse index or None, pattern captured) per clk cycle."""
    length, divider, settle = cfg.chain_len, cfg.divider, cfg.settle
    cycles = [(0, 1, None, None)] * max(settle, 1)
    for p in range(cfg.patterns):
        if cfg.launch_shift:
            for pulse in range(length - 1):
                cycles.append((1, 1, pulse, None))
                cycles += [(0, 1, None, None)] * (divider - 1)
            cycles.append((1, 1, length - 1, None))
            cycles.append((1, 0, None, p))
            cycles += [(0, 1, None, None)] * settle
        else:
            for pulse in range(length):
                cycles.append((1, 1, pulse, None))
                cycles += [(0, 1, None, None)] * (divider - 1)
            cycles += [(0, 0, None, None)] * settle
            cycles.append((1, 0, None, None))
            cycles.append((1, 0, None, p))
            cycles += [(0, 1, None, None)] * settle
    return cycles


def reference_transition(cfg, loaded, init, fault=None):
    """Cycle-by-cycle evaluation of the small plant with a delayed net.

    loaded is (P, 512, L), init (512, L), fault (net name, 0 rise or 1 fall).
    Returns the captured states (P, 512, L).
    """
    length = cfg.chain_len
    state = {small_flop(c, i): int(init[c, i]) for c in range(512) for i in range(length)}
    captured = np.zeros_like(loaded)
    previous_edge = None
    previous_driver = None
    pattern = 0
    for cycle, (clk_en, scan_en, pulse, capture) in enumerate(session_cycles(cfg)):
        if not clk_en:
            continue
        values = dict(state)
        values["scan_en"] = scan_en
        for c in range(512):
            values[f"scan_in[{c}]"] = int(loaded[pattern, c, length - 1 - pulse]) \
                if pulse is not None else 0
        for k in range(4 * length):
            values[f"random_in[{k}]"] = 0
        for name, kind, inputs in SMALL_GATES:
            value = CELL_FUNCTION[kind](*[values[x] for x in inputs])
            if fault is not None and name == fault[0]:
                driver = value
                if previous_edge == cycle - 1:
                    value = value & previous_driver if fault[1] == 0 else value | previous_driver
                previous_driver = driver
            values[name] = value
        previous_edge = cycle
        for c in range(512):
            for i in range(length):
                flop = small_flop(c, i)
                if flop in SMALL_MERGED:
                    state[flop] = values[SMALL_MERGED[flop]]
                elif scan_en:
                    state[flop] = values[f"scan_in[{c}]"] if i == 0 \
                        else values[small_flop(c, i - 1)]
                else:
                    state[flop] = values[SMALL_NEXT.get(flop, flop)]
        if pulse == length - 1:
            shifted = np.array([[state[small_flop(c, i)] for i in range(length)]
                                for c in range(512)])
            assert (shifted == loaded[pattern]).all(), f"pattern {pattern} not loaded"
        if capture is not None:
            captured[capture] = [[state[small_flop(c, i)] for i in range(length)]
                                 for c in range(512)]
            pattern += 1
    return captured


_SMALL_PLANT = []


def small_plant():
    if not _SMALL_PLANT:
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "small_plant.v")
            with open(path, "w") as f:
                f.write(small_netlist())
            _SMALL_PLANT.append(gen.GatePlant(path, SMALL_LEN))
    return _SMALL_PLANT[0]


PLANT_CHECKS = []


def plant_check(func):
    PLANT_CHECKS.append(func)
    return func


def small_patterns(rng, patterns):
    loaded = rng.integers(0, 2, size=(patterns, 512, SMALL_LEN), dtype=np.uint8)
    init = rng.integers(0, 2, size=(512, SMALL_LEN), dtype=np.uint8)
    return loaded, init


TRANSITION_SETTINGS = [
    (True, 1, 0), (True, 2, 1), (True, 1, 2),
    (False, 1, 0), (False, 2, 0), (False, 1, 1), (False, 3, 2),
]


@plant_check
def transition_against_reference():
    plant = small_plant()
    rng = np.random.default_rng(21)
    by_name = {plant.net_names[n]: n for n in plant.transition_sites}
    for launch_shift, divider, settle in TRANSITION_SETTINGS:
        cfg = m.SessionCfg(patterns=6, chain_len=SMALL_LEN, divider=divider, settle=settle,
                           launch_shift=launch_shift)
        loaded, init = small_patterns(rng, cfg.patterns)
        good = plant.capture(loaded, launch_shift=launch_shift)
        assert (good == reference_transition(cfg, loaded, init)).all(), cfg
        detected = 0
        for name in SMALL_FUNCTIONAL:
            for direction in (0, 1):
                seen = plant.transition_capture(loaded, (by_name[name], direction), cfg, init)
                expect = reference_transition(cfg, loaded, init, (name, direction))
                assert (seen == expect).all(), (cfg, name, direction)
                detected += int((seen != good).any())
        assert detected > 0, cfg


@plant_check
def transition_launch_from_scan_out():
    # n_a reads the scan-out flops of chains 0 and 1, so in LOS and in LOC
    # with D + S of 1 the launch value of pattern 0 comes from the initial state.
    plant = small_plant()
    net = {plant.net_names[n]: n for n in plant.transition_sites}["n_a"]
    rng = np.random.default_rng(5)
    for launch_shift, divider, settle in ((True, 1, 0), (False, 1, 0)):
        cfg = m.SessionCfg(patterns=1, chain_len=SMALL_LEN, divider=divider, settle=settle,
                           launch_shift=launch_shift)
        loaded, init = small_patterns(rng, 1)

        # n_a rises at capture (LOS) or launch (LOC) when the scan-out bit is 0
        loaded[0, 0, :] = 1
        loaded[0, 1, :] = 1
        outcomes = []
        for scan_out_bit in (0, 1):
            init[0, 0] = scan_out_bit
            init[1, 0] = 1
            seen = plant.transition_capture(loaded, (net, 0), cfg, init)
            expect = reference_transition(cfg, loaded, init, ("n_a", 0))
            assert (seen == expect).all(), (cfg, scan_out_bit)
            outcomes.append(seen)
        assert (outcomes[0] != outcomes[1]).any(), cfg


@plant_check
def transition_previous_pattern():
    # The faulty capture of pattern p lands in f[0] of chains 0 and 1, which
    # are the scan-out bits of V1 of pattern p+1.
    plant = small_plant()
    by_name = {plant.net_names[n]: n for n in plant.transition_sites}
    rng = np.random.default_rng(8)
    found = 0
    for launch_shift, divider, settle in ((True, 1, 0), (False, 1, 0)):
        cfg = m.SessionCfg(patterns=8, chain_len=SMALL_LEN, divider=divider, settle=settle,
                           launch_shift=launch_shift)
        loaded, init = small_patterns(rng, cfg.patterns)
        good = plant.capture(loaded, launch_shift=launch_shift)
        for name in SMALL_FUNCTIONAL:
            for direction in (0, 1):
                fault = (by_name[name], direction)
                seen = plant.transition_capture(loaded, fault, cfg, init)
                expect = reference_transition(cfg, loaded, init, (name, direction))
                assert (seen == expect).all(), (cfg, name, direction)
                for p in range(cfg.patterns - 1):
                    if (seen[p, :2, 0] == good[p, :2, 0]).all():
                        continue
                    alone = plant.transition_capture(loaded[p + 1:p + 2], fault, cfg, good[p])
                    found += int((alone[0] != seen[p + 1]).any())
        assert found > 0, cfg
        found = 0


@plant_check
def transition_chain_vectors():
    # Failing-chain vectors of in-order faulty captures, LOC and LOS, against
    # the cycle-by-cycle evaluation and the bit-by-bit parity
    plant = small_plant()
    tables = fake_tables(2)
    rng = np.random.default_rng(23)
    by_name = {plant.net_names[n]: n for n in plant.transition_sites}
    flagged = 0
    for launch_shift, divider, settle in ((True, 1, 0), (False, 1, 0), (False, 2, 1)):
        cfg = m.SessionCfg(patterns=6, chain_len=SMALL_LEN, divider=divider, settle=settle,
                           window=2, reseed=3, launch_shift=launch_shift)
        seeds = random_seeds(rng, cfg.num_seeds)
        mask = np.zeros(512, dtype=np.uint8)
        loaded, init = small_patterns(rng, cfg.patterns)
        good = plant.capture(loaded, launch_shift=launch_shift)
        table = m.chain_parities(tables, cfg, seeds, mask, good)
        for name in SMALL_FUNCTIONAL:
            for direction in (0, 1):
                bad = plant.transition_capture(loaded, (by_name[name], direction), cfg, init)
                expect = reference_transition(cfg, loaded, init, (name, direction))
                vectors = m.failing_chains(table, m.chain_parities(tables, cfg, seeds, mask, bad))
                assert (vectors == reference_parities(tables, cfg, seeds, mask, expect)
                        ^ reference_parities(tables, cfg, seeds, mask, good)).all(), \
                    (cfg, name, direction)
                flagged += int(vectors.any())
    assert flagged > 0


@plant_check
def transition_sampling():
    plant = small_plant()
    names = {plant.net_names[n] for n in plant.transition_sites}
    assert names == set(SMALL_FUNCTIONAL) | {SMALL_SHIFT_EXPOSED}, sorted(names)
    stuck_at = {plant.net_names[n] for n in plant.fault_sites}
    assert set(SMALL_INPUT_FANOUT) <= stuck_at, sorted(stuck_at)
    exposed = {plant.net_names[n] for n in plant.transition_sites if plant.shift_exposed(n)}
    assert exposed == {SMALL_SHIFT_EXPOSED}, sorted(exposed)

    # every site that leaves shifting intact, half of each direction
    sample = plant.sample_transition_faults(random.Random(3), len(SMALL_FUNCTIONAL) - 1)
    assert len({net for net, _ in sample}) == len(sample)
    assert sorted(direction for _, direction in sample) == [0] * 4 + [1] * 4
    assert {plant.net_names[net] for net, _ in sample} < set(SMALL_FUNCTIONAL)


@plant_check
def transition_shift_exposed():
    # The delayed n_w corrupts a shift, which the model does not simulate, so
    # it must never be sampled.
    plant = small_plant()
    rng = np.random.default_rng(12)
    cfg = m.SessionCfg(patterns=6, chain_len=SMALL_LEN, launch_shift=True)
    loaded, init = small_patterns(rng, cfg.patterns)
    disturbed = 0
    for direction in (0, 1):
        try:
            reference_transition(cfg, loaded, init, (SMALL_SHIFT_EXPOSED, direction))
        except AssertionError:
            disturbed += 1
    assert disturbed == 2, disturbed


# ============================================================================
# Synthesized plant through its gate table
# ============================================================================

GATE_FUNCTION = {
    0: lambda a, b, select: a,
    1: lambda a, b, select: 1 - a,
    2: lambda a, b, select: a & b,
    3: lambda a, b, select: 1 - (a & b),
    4: lambda a, b, select: a | b,
    5: lambda a, b, select: 1 - (a | b),
    6: lambda a, b, select: a ^ b,
    7: lambda a, b, select: 1 - (a ^ b),
    8: lambda a, b, select: np.where(select == 1, b, a),
}


def reference_gate_table(plant, cfg, loaded, init, faults):
    """Captures (F, P, 512, L) of the gate table, one column per fault, cycle by cycle."""
    length = cfg.chain_len
    columns = len(faults)
    flop_d = np.array([d for d, _ in plant.flop_rows])
    flop_q = np.array([q for _, q in plant.flop_rows])
    scan_in_nets = np.arange(3, 3 + 512)
    faulty = {}
    for column, (net, direction) in enumerate(faults):
        faulty.setdefault(net, []).append((column, direction))
    previous_driver = np.zeros(columns, dtype=np.uint8)
    previous_edge = None

    state = np.repeat(init.reshape(-1, 1), columns, axis=1).astype(np.uint8)
    captured = np.zeros((columns, cfg.patterns, 512, length), dtype=np.uint8)
    values = np.zeros((len(plant.net_names), columns), dtype=np.uint8)
    pattern = 0
    for cycle, (clk_en, scan_en, pulse, capture) in enumerate(session_cycles(cfg)):
        if not clk_en:
            continue
        values[:] = 0
        values[1] = 1
        values[2] = scan_en
        if pulse is not None:
            values[scan_in_nets] = loaded[pattern, :, length - 1 - pulse][:, None]
        values[flop_q] = state
        for op, a, b, select, y in plant.gate_rows:
            values[y] = GATE_FUNCTION[op](values[a], values[b], values[select])
            for column, direction in faulty.get(y, ()):
                driver = values[y, column]
                if previous_edge == cycle - 1:
                    if direction == 0:
                        values[y, column] = driver & previous_driver[column]
                    else:
                        values[y, column] = driver | previous_driver[column]
                previous_driver[column] = driver
        previous_edge = cycle
        state = values[flop_d].copy()
        if pulse == length - 1:
            shifted = state.T.reshape(columns, 512, length)
            for column in range(columns):
                assert (shifted[column] == loaded[pattern]).all(), \
                    ("shift disturbed", faults[column], pattern)
        if capture is not None:
            captured[:, capture] = state.T.reshape(columns, 512, length)
            pattern += 1
    return captured


def gate_table_checks(netlist, chain_len):
    plant = gen.GatePlant(netlist, chain_len)
    rng = np.random.default_rng(31)
    faults = plant.sample_transition_faults(random.Random(4), 24)
    for launch_shift, divider, settle in ((True, 1, 0), (True, 2, 1), (False, 1, 0),
                                          (False, 1, 2)):
        cfg = m.SessionCfg(patterns=4, chain_len=chain_len, divider=divider, settle=settle,
                           launch_shift=launch_shift)
        loaded = rng.integers(0, 2, size=(cfg.patterns, 512, chain_len), dtype=np.uint8)
        init = rng.integers(0, 2, size=(512, chain_len), dtype=np.uint8)
        good = plant.capture(loaded, launch_shift=launch_shift)
        expect = reference_gate_table(plant, cfg, loaded, init, faults + [(0, 0)])
        assert (expect[-1] == good).all(), ("fault-free", cfg)
        detected = 0
        for column, fault in enumerate(faults):
            seen = plant.transition_capture(loaded, fault, cfg, init, good)
            assert (seen == expect[column]).all(), (cfg, fault)
            detected += int((seen != good).any())
        print(f"gate table: {cfg.launch_shift and 'LOS' or 'LOC'} D={divider} S={settle}: "
              f"{len(faults)} faults agree, {detected} change a capture")
        assert detected > 0, cfg


# ============================================================================
# Runner
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="reference model checks")
    parser.add_argument("--netlist", help="synthesized plant, for the gate-table checks")
    parser.add_argument("--chain-len", type=int, default=8)
    parser.add_argument("--gate-table-only", action="store_true",
                        help="run the gate-table checks alone, on --netlist")
    args = parser.parse_args()

    if args.gate_table_only:
        if not args.netlist or not os.path.exists(args.netlist):
            print(f"FAIL plant gate_table_checks: no plant netlist at {args.netlist}")
            sys.exit(1)
        try:
            gate_table_checks(args.netlist, args.chain_len)
        except AssertionError as error:
            print(f"FAIL plant gate_table_checks: {error}")
            print("MODEL CHECKS FAILED (1)")
            sys.exit(1)
        print("MODEL CHECKS PASSED")
        return

    table_sets = [("stand-in", fake_tables())]
    if os.path.exists(m.TABLES_FILE):
        table_sets.append(("generated", m.load_tables()))
    else:
        print("note: generated tables not found, stand-in tables only")
    failed = 0
    for func in PLANT_CHECKS:
        try:
            func()
        except AssertionError as error:
            failed += 1
            print(f"FAIL plant {func.__name__}: {error}")
    if args.netlist:
        try:
            gate_table_checks(args.netlist, args.chain_len)
        except AssertionError as error:
            failed += 1
            print(f"FAIL plant gate_table_checks: {error}")
    else:
        print("note: no plant netlist given, gate-table transition checks not run")
    for label, tables in table_sets:
        for func in CHECKS:
            try:
                func(tables)
            except AssertionError as error:
                failed += 1
                print(f"FAIL {label} {func.__name__}: {error}")
    if failed:
        print(f"MODEL CHECKS FAILED ({failed})")
        sys.exit(1)
    print("MODEL CHECKS PASSED")


if __name__ == "__main__":
    main()
