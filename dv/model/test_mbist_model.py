#!/usr/bin/env python3
# ============================================================================
# test_mbist_model.py
# Self-checks of the memory BIST reference model
# ============================================================================

import os
import random
import sys
import zlib

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_mbist_model as mb  # noqa: E402

CHECKS = []


def check(func):
    CHECKS.append(func)
    return func


GEOMETRIES = [mb.MemConfig(16, 8, 0, 1), mb.MemConfig(64, 13, 2, 2),
              mb.MemConfig(256, 64, 3, 4), mb.MemConfig(100, 1, 1, 3),
              mb.MemConfig(2, 33, 1, 1)]


# ============================================================================
# Independent engine: every operation through one Memory, no vectors
# ============================================================================

def brute_session(configs, elements, mem_enable, bg_enable, memories, rdata_stuck=()):
    flags = 0
    total = 0
    records = []
    for m in range(mb.NUM_MEMORIES):
        if not mem_enable >> m & 1:
            continue
        cfg = configs[m]
        for bg, e, k, a, write, data in mb.operation_sequence(cfg, elements, bg_enable):
            if write:
                memories[m].write(a, data)
                continue
            seen = memories[m].read(a)
            for bit, value in rdata_stuck:
                seen = (seen & ~(1 << bit)) | (value << bit)
            bits = (seen ^ data) & cfg.data_mask
            if bits:
                flags |= 1 << m
                total += 1
                if len(records) < mb.KEEP_RECORDS:
                    records.append(mb.FailRecord(m, bg, e, k, a, bits))
    return flags, total, records


def random_fault(rng, cfg):
    kind = rng.randrange(4)
    a = rng.randrange(cfg.words)
    b = rng.choice([x for x in range(cfg.words) if x != a])
    if kind == 0:
        return mb.StuckAt(a, rng.randrange(cfg.width), rng.randrange(2))
    if kind == 1:
        return mb.Transition(a, rng.randrange(cfg.width), rng.random() < 0.5)
    if kind == 2:
        return mb.Coupling(a, rng.randrange(cfg.width), rng.random() < 0.5, b,
                           rng.randrange(cfg.width), rng.random() < 0.5, rng.randrange(2))
    return mb.Alias(a, b)


# ============================================================================
# Setup block and backgrounds
# ============================================================================

@check
def element_encoding():
    words = mb.setup_block([mb.MemConfig(1024, 32, 2, 3)], mb.MARCH_C_MINUS)
    assert words[0] == 2 << 28 | 2 << 24 | 31 << 16 | 1023, hex(words[0])
    # w0, then up(r0,w1), up(r1,w0), down(r0,w1), down(r1,w0), r0
    assert words[8] == (0x100C << 16 | 0x0002), hex(words[8])
    assert words[9] == (0x900C << 16 | 0x1009), hex(words[9])
    assert words[10] == 0x9009, hex(words[10])
    assert words[12] == 5 and words[13:] == [0, 0, 0]
    assert mb.ops_per_word(mb.MARCH_C_MINUS) == 10
    assert mb.ops_per_word(mb.MARCH_SS) == 22
    assert mb.ops_per_word(mb.MATS_PLUS) == 5
    assert mb.ops_per_word(mb.MARCH_LR) == 14


@check
def setup_round_trip():
    rng = random.Random(3)
    for name, elements in mb.ALGORITHMS.items():
        configs = [mb.MemConfig(rng.randint(1, 65536), rng.randint(1, 64),
                                rng.randrange(4), rng.randint(1, 4)) for _ in range(8)]
        words = mb.setup_block(configs, elements)
        assert all(0 <= w < 1 << 32 for w in words)
        back_configs, back_elements = mb.parse_setup(words)
        assert back_configs == configs, name
        assert back_elements == elements, name
        assert len(mb.setup_bytes(words)) == 64


@check
def background_bits():
    for cfg in GEOMETRIES:
        for bg in range(4):
            vector = mb.backgrounds(bg, cfg)
            for a in range(cfg.words):
                row, column = a >> cfg.col_bits, a % (1 << cfg.col_bits)
                expected = 0
                for j in range(cfg.width):
                    bit = [0, (row + column + j) % 2, row % 2, (column + j) % 2][bg]
                    expected |= bit << j
                assert mb.background(bg, a, cfg) == expected, (cfg, bg, a)
                assert int(vector[a]) == expected, (cfg, bg, a)


# ============================================================================
# Engine
# ============================================================================

@check
def session_time():
    cfg = mb.MemConfig(1024, 32, 0, 3)
    assert mb.engine_cycles([cfg] * 8, mb.MARCH_C_MINUS, 0x01, 0x1) == 10246
    configs = GEOMETRIES + [GEOMETRIES[0]] * 3
    expected = sum(2 * 22 * configs[m].words + configs[m].latency + 3 for m in (0, 2, 3))
    assert mb.engine_cycles(configs, mb.MARCH_SS, 0b1101, 0b1010) == expected


@check
def operation_order():
    cfg = mb.MemConfig(4, 4, 1, 1)
    ops = list(mb.operation_sequence(cfg, mb.MATS_PLUS, 0b0011))
    assert len(ops) == 2 * 5 * 4
    # down element of the first background visits 3, 2, 1, 0 with r1 then w0
    tail = ops[12:20]
    assert [op[3] for op in tail] == [3, 3, 2, 2, 1, 1, 0, 0]
    assert [(op[4], op[2]) for op in tail[:2]] == [(False, 0), (True, 1)]
    # checkerboard with one column bit: address 1 is row 0 column 1
    assert ops[20][0] == 1 and ops[21][5] == 0b0101


@check
def fault_free_passes():
    for cfg in GEOMETRIES:
        for name, elements in mb.ALGORITHMS.items():
            memories = {m: mb.Memory(cfg) for m in range(8)}
            result = mb.run_session([cfg] * 8, elements, 0b101, 0xF, memories)
            assert result.flags == 0 and result.total_fail_reads == 0, (cfg, name)
            assert not result.records and not result.overflow


@check
def vector_engine_against_brute():
    rng = random.Random(11)
    for trial in range(60):
        cfg = rng.choice(GEOMETRIES[:4])
        faults = [random_fault(rng, cfg) for _ in range(rng.randint(1, 3))]
        # one alias per source address
        seen = set()
        faults = [f for f in faults if not (isinstance(f, mb.Alias) and
                                            (f.address in seen or seen.add(f.address)))]
        elements = rng.choice(list(mb.ALGORITHMS.values()))
        bg_enable = rng.randint(1, 15)
        stuck = [(rng.randrange(cfg.width), rng.randrange(2))] if trial % 7 == 0 else []
        fast = {0: mb.Memory(cfg, faults), 1: mb.Memory(cfg)}
        slow = {0: mb.Memory(cfg, faults), 1: mb.Memory(cfg)}
        for _ in range(2):
            result = mb.run_session([cfg] * 8, elements, 0b11, bg_enable, fast, stuck)
            flags, total, records = brute_session([cfg] * 8, elements, 0b11, bg_enable,
                                                  slow, stuck)
            assert result.flags == flags, (trial, faults)
            assert result.total_fail_reads == total, (trial, faults)
            assert result.records == records, (trial, faults)
            assert result.fifo == records[:8]
            assert result.overflow == (total > 8)


@check
def march_c_detects_each_class():
    cfg = mb.MemConfig(64, 16, 2, 2)
    rng = random.Random(5)
    for elements in (mb.MARCH_C_MINUS, mb.MARCH_SS, mb.MARCH_LR):
        for _ in range(80):
            fault = random_fault(rng, cfg)
            result = mb.run_session([cfg] * 8, elements, 0x1, 0x1,
                                    {0: mb.Memory(cfg, [fault])})
            assert result.flags == 1, (fault, elements)
            first = result.records[0]
            assert first.memory == 0 and first.background == 0
            assert not elements[first.element].ops[first.operation][0]


@check
def fifo_overflow_and_records():
    cfg = mb.MemConfig(32, 8, 0, 1)
    faults = [mb.StuckAt(a, 0, 1) for a in range(0, 32, 3)]
    result = mb.run_session([cfg] * 8, mb.MARCH_C_MINUS, 0x1, 0x1, {0: mb.Memory(cfg, faults)})
    # r0 of elements 1, 3 and 5 fail on each of the 11 cells
    assert result.total_fail_reads == 33
    assert len(result.fifo) == 8 and result.overflow
    assert [r.address for r in result.fifo] == list(range(0, 24, 3))
    assert all(r.element == 1 and r.operation == 0 and r.fail_bits == 1 for r in result.fifo)
    assert result.records[10].address == 30 and result.records[11].element == 3
    assert result.records[11].address == 30   # element 3 runs down
    words = result.fifo[0].log_words(2)
    assert words[0] == 0xA200_0000 and words[1] == 0x0100 and words[2] == 1


@check
def count_saturates():
    cfg = mb.MemConfig(65536, 64, 3, 4)
    memories = {m: mb.Memory(cfg) for m in range(8)}
    result = mb.run_session([cfg] * 8, mb.MARCH_SS, 0xFF, 0xF, memories, [(17, 1), (18, 0)])
    # 13 reads per word; every read fails in the solid and row stripe
    # backgrounds and half of them in the other two
    assert result.flags == 0xFF
    assert result.total_fail_reads == 13 * 65536 * 8 * 3 > 1 << 24
    assert result.fail_reads == mb.FAIL_READS_MAX
    assert result.mem_result() == 0xFFFF_FFFF


# ============================================================================
# Repair
# ============================================================================

@check
def repair_register_format():
    register = mb.RepairRegister(1, 0x1234, 0, 0xFFFF, 1, 45)
    bits = register.bits()
    assert len(bits) == mb.COLLAR_REPAIR_BITS == 41
    assert bits[0] == 1 and bits[1:17] == [(0x1234 >> k) & 1 for k in range(16)]
    assert bits[17] == 0 and bits[34] == 1 and bits[35:41] == [1, 0, 1, 1, 0, 1]
    assert mb.RepairRegister.from_bits(bits) == register


@check
def repair_fixes_repairable():
    rng = random.Random(9)
    for _ in range(60):
        cfg = rng.choice(GEOMETRIES[:3])
        faults = [random_fault(rng, cfg)]
        register = mb.repair_for(cfg, faults)
        assert register is not None
        before = mb.run_session([cfg] * 8, mb.MARCH_C_MINUS, 1, 1, {0: mb.Memory(cfg, faults)})
        after = mb.run_session([cfg] * 8, mb.MARCH_C_MINUS, 1, 1,
                               {0: mb.Memory(cfg, faults, register)})
        assert before.flags == 1 and after.flags == 0, faults
    cfg = mb.MemConfig(64, 16, 2, 1)
    faults = [mb.StuckAt(9, 3, 1), mb.StuckAt(40, 3, 0), mb.StuckAt(60, 3, 1),
              mb.StuckAt(12, 7, 1)]
    register = mb.repair_for(cfg, faults)
    assert register.col_en and register.col == 3 and register.rows() == [3]
    assert mb.run_session([cfg] * 8, mb.MARCH_SS, 1, 3,
                          {0: mb.Memory(cfg, faults, register)}).flags == 0
    wrong = mb.RepairRegister(row0_en=1, row0=4)
    assert mb.run_session([cfg] * 8, mb.MARCH_C_MINUS, 1, 1,
                          {0: mb.Memory(cfg, faults[:1], wrong)}).flags == 1


@check
def chain_load():
    rng = random.Random(2)
    registers = [mb.RepairRegister(1, rng.randrange(65536), 1, rng.randrange(65536), 1,
                                   rng.randrange(64)) for _ in range(3)]
    image = mb.chain_image(registers)
    n = len(image)
    chain = mb.Chain(n)
    run = mb.load_chain(chain, image)
    assert run.verdict == "PASS" and run.updated and chain.update == image
    assert mb.registers_of(chain.update, 3) == registers
    assert run.repair_result() == 1

    for length in (n - 1, n + 1, n + 41):
        chain = mb.Chain(length)
        run = mb.load_chain(chain, image)
        assert run.mismatch and chain.update == [0] * length, length

    ones = [1] * n
    chain = mb.Chain(n, broken=50)
    run = mb.load_chain(chain, ones)
    assert run.mismatch and run.first_mismatch == 0 and not run.updated
    # every bit passes the stuck stage, so the first image bit of the other
    # value is the first mismatch
    chain = mb.Chain(n, stuck=(7, 0))
    run = mb.load_chain(chain, [0] * 10 + [1] * (n - 10))
    assert run.mismatch and run.first_mismatch == 10
    assert run.repair_result() == 10 << 16 | 2
    chain = mb.Chain(n, stuck=(7, 1))
    run = mb.load_chain(chain, [1] * 3 + [0] * (n - 3))
    assert run.mismatch and run.first_mismatch == 3
    chain = mb.Chain(n, stuck=(7, 1))
    assert mb.load_chain(chain, ones).updated


@check
def crc_against_zlib():
    rng = random.Random(4)
    for size in (0, 1, 4, 68, 200):
        data = bytes(rng.randrange(256) for _ in range(size))
        assert mb.crc32(data) == zlib.crc32(data), size
    assert mb.crc32(b"123456789") == 0xCBF43926


@check
def repair_table_entry():
    rng = random.Random(6)
    bits = [rng.randrange(2) for _ in range(123)]
    entry = mb.repair_entry(bits, reserved_fill=0x5A)
    assert len(entry) == 128
    assert int.from_bytes(entry[0:4], "little") == 123
    crc = zlib.crc32(entry[0:4] + entry[64:128])
    assert int.from_bytes(entry[4:8], "little") == crc
    assert mb.check_entry(entry) == 123
    assert mb.entry_bits(entry, 123) == bits
    assert entry[64] == sum(bits[k] << k for k in range(8))

    assert mb.check_entry(mb.repair_entry(bits, crc_flip=1)) is None
    corrupted = bytearray(entry)
    corrupted[100] ^= 0x10
    assert mb.check_entry(bytes(corrupted)) is None
    reserved = bytearray(entry)
    reserved[20] ^= 0xFF
    assert mb.check_entry(bytes(reserved)) == 123
    assert mb.check_entry(mb.repair_entry(bits, length=0)) is None
    assert mb.check_entry(mb.repair_entry(bits, length=513)) is None
    assert mb.check_entry(mb.repair_entry([1] * 512)) == 512
    words = mb.image_words(bits)
    assert words[0] == sum(bits[k] << k for k in range(32)) and words[4:] == [0] * 12


# ============================================================================
# Runner
# ============================================================================


def main():
    failed = 0
    for func in CHECKS:
        try:
            func()
        except AssertionError as error:
            failed += 1
            print(f"FAIL {func.__name__}: {error}")
    if failed:
        print(f"MBIST MODEL CHECKS FAILED ({failed})")
        sys.exit(1)
    print(f"MBIST MODEL CHECKS PASSED ({len(CHECKS)})")


if __name__ == "__main__":
    main()
