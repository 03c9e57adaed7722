#!/usr/bin/env python3
# ============================================================================
# memmodel_gen.py
# Cases of the memory collar bench from the model
# ============================================================================

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_mbist_model as mb  # noqa: E402

NUM_FIELDS = 6

FAULT_KIND = {mb.StuckAt: 0, mb.Transition: 1, mb.Coupling: 2, mb.Alias: 3}
CHAIN_BROKEN = 1
CHAIN_STUCK = 2


def line(key, values=(), label="-"):
    fields = list(values) + [0] * (NUM_FIELDS - len(values))
    return f"{key} " + " ".join(f"{int(v):x}" for v in fields) + f" {label}\n"


def fault_fields(fault):
    """Fields 1 to 5 of a fault line."""
    kind = FAULT_KIND[type(fault)]
    if isinstance(fault, mb.StuckAt):
        return [kind, fault.address, fault.bit | fault.value << 8, 0, 0]
    if isinstance(fault, mb.Transition):
        return [kind, fault.address, fault.bit | int(fault.rising) << 9, 0, 0]
    if isinstance(fault, mb.Coupling):
        return [kind, fault.aggressor, fault.aggressor_bit | fault.value << 8
                | int(fault.rising) << 9 | int(fault.inversion) << 10,
                fault.victim, fault.victim_bit]
    return [kind, fault.address, 0, fault.target, 0]


def register_value(register):
    return sum(bit << k for k, bit in enumerate(register.bits()))


def random_fault(rng, cfg, kind=None):
    kind = rng.randrange(4) if kind is None else kind
    a = rng.randrange(cfg.words)
    b = (a + rng.randrange(1, cfg.words)) % cfg.words
    if kind == 0:
        return mb.StuckAt(a, rng.randrange(cfg.width), rng.randrange(2))
    if kind == 1:
        return mb.Transition(a, rng.randrange(cfg.width), rng.random() < 0.5)
    if kind == 2:
        return mb.Coupling(a, rng.randrange(cfg.width), rng.random() < 0.5, b,
                           rng.randrange(cfg.width), rng.random() < 0.5, rng.randrange(2))
    return mb.Alias(a, b)


# ============================================================================
# Domain under the model
# ============================================================================

class Domain:
    """Collars, faults and chain of one domain, and the lines that set them."""

    def __init__(self, configs, faults=None, extra=0, chain_fault=None):
        self.configs = list(configs)
        self.faults = faults or {}
        self.memories = {m: mb.Memory(cfg, self.faults.get(m, ()))
                         for m, cfg in enumerate(self.configs)}
        self.extra = extra
        length = mb.COLLAR_REPAIR_BITS * len(self.configs) + extra
        broken = stuck = None
        if chain_fault is not None:
            kind, stage, value = chain_fault
            broken = stage if kind == CHAIN_BROKEN else None
            stuck = (stage, value) if kind == CHAIN_STUCK else None
        self.chain_fault = chain_fault
        self.chain = mb.Chain(length, broken=broken, stuck=stuck)
        self.rdata_stuck = []

    def setting_lines(self, prefix=""):
        out = []
        for m, cfg in enumerate(self.configs):
            out.append(line(prefix + "geometry", [m, cfg.words, cfg.width, cfg.col_bits,
                                                  cfg.latency]))
        for m, faults in sorted(self.faults.items()):
            for fault in faults:
                out.append(line(prefix + "fault", [m] + fault_fields(fault),
                                type(fault).__name__))
        if self.extra:
            out.append(line(prefix + "extra", [self.extra]))
        if self.chain_fault is not None:
            out.append(line(prefix + "chain_fault", list(self.chain_fault)))
        return out

    def stuck_fields(self):
        mask = value = 0
        for bit, v in self.rdata_stuck:
            mask |= 1 << bit
            value |= v << bit
        return [mask, value]

    def configs8(self):
        return self.configs + [self.configs[0]] * (mb.NUM_MEMORIES - len(self.configs))

    def run(self, elements, mem_enable, bg_enable):
        return mb.run_session(self.configs8(), elements, mem_enable, bg_enable,
                              self.memories, self.rdata_stuck)

    def load(self, bits):
        run = mb.load_chain(self.chain, bits)
        if run.updated:
            self.apply_update()
        return run

    def apply_update(self):
        registers = mb.registers_of(self.chain.update, len(self.configs))
        for m, register in enumerate(registers):
            self.memories[m].repair = register

    def power_down(self):
        self.chain.power_down()
        self.apply_update()

    def repair_image(self, registers=None):
        if registers is None:
            registers = []
            for m, cfg in enumerate(self.configs):
                register = mb.repair_for(cfg, self.faults.get(m, ())) if m in self.faults \
                    else mb.RepairRegister()
                registers.append(register or mb.RepairRegister())
        return mb.chain_image(registers, self.extra)


def setup_lines(configs, elements):
    return [line("setup", [k, word]) for k, word in enumerate(mb.setup_block(configs, elements))]


def session_lines(domain, elements, mem_enable, bg_enable, label):
    result = domain.run(elements, mem_enable, bg_enable)
    out = setup_lines(domain.configs8(), elements)
    out.append(line("session", [mem_enable, bg_enable], label))
    # The bench keeps the first 16 records
    records = result.records[:16]
    out.append(line("expect_session", [result.flags, result.total_fail_reads, result.cycles,
                                       len(records)], label))
    for r in records:
        out.append(line("expect_record", [r.memory, r.background, r.element, r.operation,
                                          r.address, r.fail_bits], label))
    return out, result


def load_lines(domain, bits, label):
    out = [line("image", [k, word]) for k, word in enumerate(mb.image_words(bits))]
    out.append(line("load", [len(bits)], label))
    run = domain.load(bits)
    out.append(line("expect_load", [int(run.mismatch), run.first_mismatch, int(run.updated)],
                    label))
    for m in range(len(domain.configs)):
        out.append(line("expect_repair", [m, register_value(domain.memories[m].repair)], label))
    return out, run


# ============================================================================
# Bench cases
# ============================================================================

BENCH_GEOMETRIES = [mb.MemConfig(16, 8, 0, 1), mb.MemConfig(64, 13, 2, 2),
                    mb.MemConfig(256, 64, 3, 4), mb.MemConfig(100, 1, 1, 3),
                    mb.MemConfig(1024, 32, 0, 3)]


def case_march(rng):
    faults = {}
    for m, cfg in enumerate(BENCH_GEOMETRIES):
        faults[m] = []
        used = set()
        for kind in range(4):
            if cfg.width == 1 and kind == 2:
                continue
            fault = random_fault(rng, cfg, kind)
            addresses = mb.fault_addresses(fault)
            if addresses & used:
                continue
            used |= addresses
            faults[m].append(fault)
    domain = Domain(BENCH_GEOMETRIES, faults)
    out = domain.setting_lines()
    for name, elements, mem_enable, bg_enable in (
            ("march_c_minus", mb.MARCH_C_MINUS, 0b11111, 0xF),
            ("march_ss", mb.MARCH_SS, 0b01111, 0x5),
            ("mats_plus", mb.MATS_PLUS, 0b10110, 0xA),
            ("march_lr", mb.MARCH_LR, 0b01001, 0x3)):
        lines, _ = session_lines(domain, elements, mem_enable, bg_enable, name)
        out += lines
    domain.rdata_stuck = [(5, 1)]
    out.append(line("rdata_stuck", domain.stuck_fields()))
    lines, _ = session_lines(domain, mb.MATS_PLUS, 0b00111, 0x1, "rdata_stuck")
    return out + lines


def case_repair(rng):
    configs = BENCH_GEOMETRIES[:3]
    faults = {0: [mb.StuckAt(5, 3, 1), mb.Transition(9, 6, True)],
              1: [mb.Coupling(3, 2, True, 40, 7, True)],
              2: [mb.StuckAt(17, 40, 0), mb.StuckAt(100, 40, 1), mb.StuckAt(201, 40, 1),
                  mb.Alias(30, 31)]}
    domain = Domain(configs, faults)
    out = domain.setting_lines()
    lines, before = session_lines(domain, mb.MARCH_C_MINUS, 0b111, 0x3, "before")
    assert before.flags == 0b111
    out += lines
    lines, run = load_lines(domain, domain.repair_image(), "repair")
    assert not run.mismatch
    out += lines
    lines, after = session_lines(domain, mb.MARCH_C_MINUS, 0b111, 0x3, "after")
    assert after.flags == 0
    out += lines
    wrong = [mb.RepairRegister(row0_en=1, row0=2), mb.RepairRegister(), mb.RepairRegister()]
    lines, _ = load_lines(domain, domain.repair_image(wrong), "wrong_row")
    out += lines
    lines, result = session_lines(domain, mb.MARCH_SS, 0b111, 0x1, "wrong_row")
    assert result.flags == 0b111
    out += lines
    lines, _ = load_lines(domain, domain.repair_image(), "repair_again")
    out += lines
    out.append(line("power_cycle"))
    domain.power_down()
    for m in range(len(configs)):
        out.append(line("expect_repair", [m, 0], "power_cycle"))
    lines, result = session_lines(domain, mb.MARCH_C_MINUS, 0b111, 0x1, "after_power")
    assert result.flags == 0b111
    return out + lines


def case_chain(rng):
    configs = BENCH_GEOMETRIES[:3]
    out = []
    cases = [("good_extra", 5, None), ("broken", 0, (CHAIN_BROKEN, 60, 0)),
             ("stuck0", 0, (CHAIN_STUCK, 20, 0)), ("stuck1", 0, (CHAIN_STUCK, 100, 1))]
    for label, extra, chain_fault in cases:
        domain = Domain(configs, extra=extra, chain_fault=chain_fault)
        out.append(line("clear_chain"))
        out += domain.setting_lines()
        registers = [mb.RepairRegister(1, rng.randrange(16), 1, rng.randrange(16), 1,
                                       rng.randrange(8)) for _ in configs]
        bits = domain.repair_image(registers)
        lines, run = load_lines(domain, bits, label)
        assert run.mismatch == (chain_fault is not None), label
        out += lines
        # image one stage short of the chain
        lines, run = load_lines(domain, bits[:-1], label + "_short")
        assert run.mismatch
        out += lines
        out.append(line("power_cycle"))
        domain.power_down()
    return out


def main():
    parser = argparse.ArgumentParser(description="memory collar bench cases")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    rng = random.Random(args.seed)
    for name, make in (("march", case_march), ("repair", case_repair), ("chain", case_chain)):
        lines = make(rng)
        with open(os.path.join(args.outdir, f"{name}.txt"), "w") as f:
            f.writelines(lines)
            f.write(line("end"))
    print("memmodel_gen: march, repair and chain cases written")


if __name__ == "__main__":
    main()
