#!/usr/bin/env python3
# ============================================================================
# top_gen_mem.py
# Memory BIST and repair top-level cases from the model
# ============================================================================

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_mbist_model as mb  # noqa: E402
from memmodel_gen import CHAIN_BROKEN, CHAIN_STUCK, Domain, fault_fields  # noqa: E402
from memmodel_gen import random_fault, register_value  # noqa: E402

NUM_DOMAINS = 4
NUM_FIELDS = 6

VERDICT = {"NONE": 0, "PASS": 1, "FAIL": 2, "ABORT": 3, "ERROR": 4, "NOT_RUN": 5}

# Base of the repair table in the boot cases, also set as RepairBaseReset of
# the boot testbench
BOOT_REPAIR_BASE = 0x0001_8000
REPAIR_BASE = 0x0001_C000
WRONG_REPAIR_BASE = 0x0001_D000

# Register offsets
REG_BUDGET = 0x020
REG_ALARM_STATUS = 0x090
REG_INT_STATUS = 0x080
REG_REPAIR_BASE = 0x0C0
REG_REPAIR_AUTO_EN = 0x0C4
REG_REPAIR_WEIGHT = 0x0C8
REG_REPAIR_REQ = 0x0CC
REG_REPAIR_STATUS = 0x0D0
REG_MEM_FLAGS = 0x0D4

EP_CFG2 = 0x003
EP_CTRL = 0x030
EP_MEM_SETUP = 0x040
EP_REPAIR_IMAGE = 0x050
EP_REPAIR_LEN = 0x060

ALARM_PROGRAM = 1 << 0
ALARM_REPAIR = 1 << 2
INT_REPAIR_FAIL = 1 << 6

# Disturbances
ABORT_PIN = 1
POR = 3
RST = 4
POWER = 5
PHASE_MEMORY = 1
PHASE_REPAIR = 2
PHASE_UPDATE = 3
PHASE_ENDED = 4
PHASE_IN_RST = 5

# Cycles from the EP_CFG2 WRITE offered on the channel to the INJECT write
INJECT_DELAY = 0

# ============================================================================
# Test plan geometries, per domain
# ============================================================================

PLAN = [
    [mb.MemConfig(512, 32, 0, 3), mb.MemConfig(64, 13, 2, 2), mb.MemConfig(256, 64, 3, 4)],
    [mb.MemConfig(16, 8, 0, 1), mb.MemConfig(128, 24, 1, 2), mb.MemConfig(100, 1, 1, 3),
     mb.MemConfig(48, 64, 2, 1)],
    [mb.MemConfig(384, 16, 2, 4), mb.MemConfig(32, 40, 3, 2)],
    [mb.MemConfig(200, 7, 0, 1), mb.MemConfig(64, 64, 1, 3), mb.MemConfig(8, 33, 3, 4),
     mb.MemConfig(96, 48, 2, 2)],
]

SMALL = [
    [mb.MemConfig(32, 16, 1, 2), mb.MemConfig(16, 8, 0, 1)],
    [mb.MemConfig(24, 12, 0, 3), mb.MemConfig(32, 64, 2, 4)],
    [mb.MemConfig(16, 33, 2, 1), mb.MemConfig(20, 5, 1, 2)],
    [mb.MemConfig(32, 20, 3, 3), mb.MemConfig(8, 64, 0, 4)],
]


class Image:
    """Sparse 64-bit memory image, one region per table."""

    def __init__(self, base=0x1000):
        self.words = {}
        self.next = base
        self.regions = []

    def alloc(self, size, label):
        address = (self.next + 63) & ~63
        self.next = address + size + 64
        self.regions.append((address, address + size - 1, label))
        return address

    def put64(self, address, value):
        assert address % 8 == 0
        self.words[address // 8] = value & 0xFFFF_FFFF_FFFF_FFFF

    def write(self, path):
        with open(path, "w") as f:
            last = None
            for word in sorted(self.words):
                if last is None or word != last + 1:
                    f.write(f"@{word:x}\n")
                f.write(f"{self.words[word]:016x}\n")
                last = word


def line(key, values=(), label="-"):
    fields = list(values) + [0] * (NUM_FIELDS - len(values))
    return f"{key} " + " ".join(f"{int(v):x}" for v in fields) + f" {label}\n"


def mem_desc_word0(domain, weight, mem_enable, bg_enable, last):
    return (domain & 3 | 1 << 2 | int(last) << 7 | (weight & 0xFF) << 8
            | (mem_enable & 0xFF) << 16 | (bg_enable & 0xF) << 24)


# ============================================================================
# Case
# ============================================================================

class MemCase:
    """One top-level memory case: program images, settings, steps and
    expectations. The domains carry the model state through the case."""

    def __init__(self, name, plan=None, boot=False):
        self.name = name
        self.boot = boot
        plan = plan or PLAN
        self.domains = [Domain(plan[d]) for d in range(NUM_DOMAINS)]
        self.image = Image(base=0x1000)
        self.settings = []
        self.steps = []
        self.expects = []
        self.programs = {}
        self.session_count = [0] * NUM_DOMAINS
        self.event_count = [0] * NUM_DOMAINS
        self.slot_faults = {}
        self.tables = {}
        self.watchdog = 0

    # ------------------------------------------------------------------
    # Settings
    # ------------------------------------------------------------------

    def set(self, key, *values, label="-"):
        self.settings.append(line(key, values, label))

    def step(self, key, *values, label="-"):
        self.steps.append(line(key, values, label))

    def expect(self, key, *values, label="-"):
        self.expects.append(line(key, values, label))

    def set_faults(self, d, faults, slot=0xFF):
        """Faults of domain d, from its session number slot on (0xFF: from
        the start). The model domain takes them at once."""
        domain = self.domains[d]
        domain.faults = faults
        for m, cfg in enumerate(domain.configs):
            memory = mb.Memory(cfg, faults.get(m, ()), domain.memories[m].repair)
            domain.memories[m] = memory
        for m, fault_list in sorted(faults.items()):
            for fault in fault_list:
                f = fault_fields(fault)
                self.set("mem_fault", d, slot, m, f[0], f[1] | f[2] << 16, f[3] | f[4] << 16,
                         label=type(fault).__name__)

    # ------------------------------------------------------------------
    # Program
    # ------------------------------------------------------------------

    def memory_program(self, sessions, label):
        """sessions: [(domain, elements, mem_enable, bg_enable, weight)].
        Returns the program base and the model results in order."""
        count = len(sessions)
        base = self.image.alloc(64 * count, f"program {label}")
        results = []
        for k, (d, elements, mem_enable, bg_enable, weight) in enumerate(sessions):
            domain = self.domains[d]
            words = mb.setup_block(domain.configs8(), elements)
            setup = self.image.alloc(64, f"setup {label} {k}")
            for beat in range(8):
                self.image.put64(setup + 8 * beat, words[2 * beat] | words[2 * beat + 1] << 32)
            desc = base + 64 * k
            self.image.put64(desc, mem_desc_word0(d, weight, mem_enable, bg_enable,
                                                  k == count - 1))
            for w in range(1, 8):
                self.image.put64(desc + 8 * w, setup if w == 2 else 0)
            results.append((d, elements, mem_enable, bg_enable))
        self.programs[label] = base
        return base, results

    def event(self, d, allowed, label):
        """Next report on d; allowed is a mask of verdict codes."""
        self.expect("exp_event", d, allowed, label=label)
        self.event_count[d] += 1
        return self.event_count[d] - 1

    def run_memory(self, d, elements, mem_enable, bg_enable, verdict=None, allowed=None):
        """Model of one MEMORY session on d, with its expectations. The fail
        records are tied to the session's report by its number on d."""
        result = self.domains[d].run(elements, mem_enable, bg_enable)
        self.session_count[d] += 1
        verdict = verdict or result.verdict
        index = self.event_count[d]
        self.expect("exp_mem_session", d, index, result.flags, result.total_fail_reads,
                    result.cycles, len(result.records), label=result.verdict)
        for r in result.records:
            self.expect("exp_mem_record", d, index, r.head1(), r.address, r.fail_bits)
        self.event(d, allowed or 1 << VERDICT[verdict], verdict)
        return result

    def repair_table(self, base, images, crc_flip=None, label="repair table"):
        """Four entries at base, each from a bit list or None."""
        crc_flip = crc_flip or {}
        self.image.regions.append((base, base + 4 * mb.REPAIR_ENTRY_BYTES - 1, label))
        for d in range(NUM_DOMAINS):
            bits = images[d] if images[d] is not None else [0]
            entry = mb.repair_entry(bits, reserved_fill=0x30 + d, crc_flip=crc_flip.get(d, 0))
            for k in range(0, mb.REPAIR_ENTRY_BYTES, 8):
                self.image.put64(base + mb.REPAIR_ENTRY_BYTES * d + k,
                                 int.from_bytes(entry[k:k + 8], "little"))
        self.tables[base] = images

    def fuse(self, base):
        self.set("mem_fuse", base, base + 4 * mb.REPAIR_ENTRY_BYTES - 1)

    def run_repair(self, d, bits, verdict=None, allowed=None, report=True):
        """Model of one REPAIR session on d with an image."""
        run = self.domains[d].load(bits)
        verdict = verdict or run.verdict
        if report:
            self.event(d, allowed or 1 << VERDICT[verdict], "repair_" + verdict)
        return run

    def expect_collars(self, d):
        for m in range(len(self.domains[d].configs)):
            self.expect("exp_collar", d, m, register_value(self.domains[d].memories[m].repair))

    # ------------------------------------------------------------------
    # Files
    # ------------------------------------------------------------------

    def write(self, directory):
        self.image.write(os.path.join(directory, f"{self.name}.mem"))
        with open(os.path.join(directory, f"{self.name}.cfg"), "w") as f:
            f.write(line("program_base", [min(self.programs.values(), default=0x1000)]))
            for low, high, label in self.image.regions:
                if "repair table" not in label:
                    f.write(line("region", [low, high], label.replace(" ", "_")))
            f.write(line("plant", [1, 8]))
            if self.watchdog:
                f.write(line("watchdog", [self.watchdog]))
            f.write(line("end"))
        with open(os.path.join(directory, f"{self.name}.exp"), "w") as f:
            f.write(line("end"))
        with open(os.path.join(directory, f"{self.name}.mcfg"), "w") as f:
            f.write(line("mem_boot", [int(self.boot), BOOT_REPAIR_BASE]))
            for d, domain in enumerate(self.domains):
                for m, cfg in enumerate(domain.configs):
                    f.write(line("mem_geometry", [d, m, cfg.words, cfg.width, cfg.col_bits,
                                                  cfg.latency]))
                if domain.extra:
                    f.write(line("mem_extra", [d, domain.extra]))
                if domain.chain_fault is not None:
                    f.write(line("mem_chain_fault", [d] + list(domain.chain_fault)))
            f.writelines(self.settings)
            for base, label in sorted((v, k) for k, v in self.programs.items()):
                f.write(line("mem_program", [base], label.replace(" ", "_")))
            f.writelines(self.steps)
            f.write(line("step_end"))
            f.writelines(self.expects)
            f.write(line("end"))


# ============================================================================
# Shared pieces
# ============================================================================

def repairable_faults(rng, configs, per_memory=1):
    """Faults that one repair register covers, on every memory."""
    faults = {}
    for m, cfg in enumerate(configs):
        chosen = []
        while len(chosen) < per_memory:
            fault = random_fault(rng, cfg, rng.randrange(4) if cfg.width > 1 else 0)
            if mb.repair_for(cfg, chosen + [fault]) is not None and not (
                    mb.fault_addresses(fault) & set().union(
                        *[mb.fault_addresses(x) for x in chosen])):
                chosen.append(fault)
        faults[m] = chosen
    return faults


def image_for(domain, faults):
    registers = [mb.repair_for(cfg, faults.get(m, ())) or mb.RepairRegister()
                 for m, cfg in enumerate(domain.configs)]
    return mb.chain_image(registers, domain.extra)


def full_mask(d, plan=None):
    return (1 << len((plan or PLAN)[d])) - 1


def sw_program(case, base, weight_budget=None):
    if weight_budget is not None:
        case.step("step_apb_write", REG_BUDGET, weight_budget)
    case.step("step_sw_program", base)
    case.step("step_wait_program")


# ============================================================================
# Cases
# ============================================================================

def case_geometries(rng):
    case = MemCase("mem_geometries")
    sessions = []
    for d in range(NUM_DOMAINS):
        sessions.append((d, mb.MARCH_C_MINUS, full_mask(d), 0b0011, 0x10))
    for d in range(NUM_DOMAINS):
        sessions.append((d, mb.MARCH_SS, full_mask(d), 0b1100, 0x10))
    base, results = case.memory_program(sessions, "geometries")
    for d, elements, mem_enable, bg_enable in results:
        assert case.run_memory(d, elements, mem_enable, bg_enable).flags == 0
    sw_program(case, base)
    for d in range(NUM_DOMAINS):
        case.expect("exp_mem_flags", d, 0)
    return case


def case_big(rng):
    plan = [list(PLAN[0]), list(PLAN[1]), list(PLAN[2]), list(PLAN[3])]
    plan[2] = [mb.MemConfig(65536, 16, 3, 2)]
    case = MemCase("mem_big", plan)
    cfg = plan[2][0]
    faults = {0: [mb.StuckAt(65535, 15, 1), mb.Alias(40000, 40001),
                  mb.Coupling(1, 0, True, 65534, 3, True)]}
    case.set_faults(2, faults)
    base, results = case.memory_program([(2, mb.MARCH_C_MINUS, 0x1, 0x1, 0x10)], "big")
    result = case.run_memory(2, mb.MARCH_C_MINUS, 0x1, 0x1)
    assert result.flags == 1 and cfg.words == 65536
    sw_program(case, base)
    case.expect("exp_mem_flags", 2, 1)
    case.watchdog = 900000
    return case


def case_campaign(rng):
    """56 faults, 14 of each class, one per session and each with at most
    eight failing reads, so that every session logs all of them."""
    case = MemCase("mem_campaign", SMALL)
    algorithms = [mb.MARCH_C_MINUS, mb.MARCH_SS, mb.MATS_PLUS, mb.MARCH_LR]
    plans = []
    total = 0
    counts = [0, 0, 0, 0]
    kinds = [k % 4 for k in range(56)]
    rng.shuffle(kinds)
    slot = [0] * NUM_DOMAINS
    sessions = []
    while kinds:
        d = len(sessions) % NUM_DOMAINS
        domain = case.domains[d]
        elements = algorithms[(len(sessions) // NUM_DOMAINS) % 4]
        for _attempt in range(200):
            m = rng.randrange(len(domain.configs))
            cfg = domain.configs[m]
            kind = kinds[0] if cfg.width > 1 or kinds[0] != 2 else 0
            fault = random_fault(rng, cfg, kind)
            bg = 1 << rng.randrange(4)
            trial = mb.Memory(cfg, [fault])
            result = mb.run_session(domain.configs8(), elements, 1 << m, bg, {m: trial})
            if 1 <= result.total_fail_reads <= 8:
                break
        else:
            raise RuntimeError("no fault with a short log")
        counts[FAULT_INDEX[type(fault)]] += 1
        kinds.pop(0)
        total += 1
        plans.append((d, slot[d], {m: [fault]}, elements, 1 << m, bg))
        sessions.append((d, elements, 1 << m, bg, 0x10))
        slot[d] += 1
    assert total >= 50 and min(counts) >= 12, counts
    base, _ = case.memory_program(sessions, "campaign")

    # Each session on a fresh memory with its own fault
    last_flags = {}
    for d, index, faults, elements, mem_enable, bg in plans:
        domain = case.domains[d]
        for m, cfg in enumerate(domain.configs):
            domain.memories[m] = mb.Memory(cfg, faults.get(m, ()))
        for m, fault_list in faults.items():
            for fault in fault_list:
                f = fault_fields(fault)
                case.set("mem_fault", d, index, m, f[0], f[1] | f[2] << 16, f[3] | f[4] << 16,
                         label=type(fault).__name__)
        last_flags[d] = case.run_memory(d, elements, mem_enable, bg).flags
    case.set("mem_clear_each", 1)
    # One session at a time, so MEM_FLAGS can be read after each report
    case.step("step_flags_each", 1)
    sw_program(case, base, weight_budget=0x10)
    for d in range(NUM_DOMAINS):
        case.expect("exp_mem_flags", d, last_flags[d])
    case.expect("exp_alarm", ALARM_PROGRAM, ALARM_PROGRAM)
    case.watchdog = 600000
    print(f"top_gen_mem: campaign of {total} faults, per class {counts}")
    return case


FAULT_INDEX = {mb.StuckAt: 0, mb.Transition: 1, mb.Coupling: 2, mb.Alias: 3}


def case_repair(rng):
    case = MemCase("mem_repair", SMALL)
    d = 1
    domain = case.domains[d]
    faults = repairable_faults(rng, domain.configs, 2)
    case.set_faults(d, faults)
    good = image_for(domain, faults)
    wrong = [mb.RepairRegister(row0_en=1, row0=(mb.repair_for(cfg, faults[m]).row0 + 1)
                               % (cfg.words >> cfg.col_bits))
             for m, cfg in enumerate(domain.configs)]
    wrong_bits = mb.chain_image(wrong, domain.extra)
    case.repair_table(REPAIR_BASE, [good if k == d else None for k in range(4)])
    case.repair_table(WRONG_REPAIR_BASE, [wrong_bits if k == d else None for k in range(4)],
                      label="repair table wrong")
    case.fuse(REPAIR_BASE)
    case.set("mem_fuse_extra", WRONG_REPAIR_BASE, WRONG_REPAIR_BASE + 511)
    base, _ = case.memory_program([(d, mb.MARCH_C_MINUS, 0b11, 0b0101, 0x10)], "repair")

    case.step("step_fuse_valid", 1)
    assert case.run_memory(d, mb.MARCH_C_MINUS, 0b11, 0b0101).flags == 0b11
    sw_program(case, base)
    case.step("step_expect_reg", REG_MEM_FLAGS, 0xFF << 8 * d, 0b11 << 8 * d, label="before")

    case.step("step_apb_write", REG_REPAIR_BASE, REPAIR_BASE)
    case.step("step_apb_write", REG_REPAIR_REQ, 1 << d)
    case.step("step_wait_events", d, 2)
    case.step("step_wait_done", 1 << d, 1 << d)
    assert case.run_repair(d, good).verdict == "PASS"
    for m in range(len(domain.configs)):
        case.step("step_expect_collar", d, m, register_value(domain.memories[m].repair))
    assert case.run_memory(d, mb.MARCH_C_MINUS, 0b11, 0b0101).flags == 0
    sw_program(case, base)
    case.step("step_expect_reg", REG_MEM_FLAGS, 0xFF << 8 * d, 0, label="after")

    case.step("step_apb_write", REG_REPAIR_BASE, WRONG_REPAIR_BASE)
    case.step("step_apb_write", REG_REPAIR_REQ, 1 << d)
    case.step("step_wait_events", d, 4)
    assert case.run_repair(d, wrong_bits).verdict == "PASS"
    result = case.run_memory(d, mb.MARCH_C_MINUS, 0b11, 0b0101)
    assert result.flags == 0b11
    sw_program(case, base)
    case.expect("exp_mem_flags", d, 0b11)
    case.expect("exp_done", 1 << d, 1 << d)
    case.expect("exp_reg", REG_REPAIR_STATUS, 0x7 << 8 + 3 * d, 1 << 8 + 3 * d)
    case.expect_collars(d)
    return case


def case_chain_broken(rng):
    case = MemCase("mem_chain_broken", SMALL)
    case.domains[0] = Domain(SMALL[0], chain_fault=(CHAIN_BROKEN, 30, 0))
    case.domains[3] = Domain(SMALL[3], chain_fault=(CHAIN_STUCK, 50, 1))
    images = [None] * 4
    for d in (0, 3):
        registers = [mb.RepairRegister(1, rng.randrange(8), 0, 0, 1, rng.randrange(8))
                     for _ in SMALL[d]]
        images[d] = mb.chain_image(registers)
    case.repair_table(REPAIR_BASE, images)
    case.fuse(REPAIR_BASE)
    case.step("step_fuse_valid", 1)
    case.step("step_apb_write", REG_REPAIR_BASE, REPAIR_BASE)
    case.step("step_apb_write", REG_REPAIR_REQ, 0b1001)
    case.step("step_wait_events", 0, 1)
    case.step("step_wait_events", 3, 1)
    for d in (0, 3):
        run = case.run_repair(d, images[d])
        assert run.mismatch and not run.updated
        case.expect("exp_updates", d, 0)
        case.expect_collars(d)
    case.expect("exp_done", 0b1001, 0)
    case.expect("exp_reg", REG_REPAIR_STATUS, 0xFFF << 8, VERDICT["FAIL"] << 8
                | VERDICT["FAIL"] << 17)
    case.expect("exp_alarm", ALARM_REPAIR, ALARM_REPAIR)
    case.expect("exp_reg", REG_INT_STATUS, INT_REPAIR_FAIL, INT_REPAIR_FAIL)
    return case


def case_inrun(rng):
    case = MemCase("mem_inrun", SMALL)
    d = 1
    case.set_faults(d, {1: [mb.StuckAt(9, 40, 1)]})
    base, _ = case.memory_program([(d, mb.MARCH_LR, 0b11, 0b1111, 0x10)], "inrun")
    result = case.run_memory(d, mb.MARCH_LR, 0b11, 0b1111)
    assert result.flags == 0b10
    case.step("step_inrun", 1 << d)
    sw_program(case, base)
    case.expect("exp_mem_flags", d, 0b10)
    return case


def case_disturb(kind, phase, rng):
    """Abort, por_n, rst_n or power-down in mid-memory test or mid-repair.
    The disturbance step makes an access in the first cycle after it, then
    a session that passes follows."""
    names = {ABORT_PIN: "abort", POR: "por", RST: "rst", POWER: "pwr"}
    name = f"mem_{names[kind]}_{'memory' if phase == PHASE_MEMORY else 'repair'}"
    case = MemCase(name, SMALL)
    d = 2
    domain = case.domains[d]
    cut = {ABORT_PIN: "ABORT", POR: None, RST: None, POWER: "ERROR"}[kind]
    if phase == PHASE_MEMORY:
        case.domains[d] = domain = Domain([mb.MemConfig(256, 16, 1, 2), mb.MemConfig(32, 8, 0, 1)])
        case.set_faults(d, {1: [mb.StuckAt(3, 2, 0)]})
        base, _ = case.memory_program([(d, mb.MARCH_C_MINUS, 0b11, 0b1111, 0x10)], name)
        if cut is not None:
            case.session_count[d] += 1
            case.event(d, 1 << VERDICT[cut], cut)
        case.step("step_sw_start", base)
        case.step("step_disturb", kind, phase, d, 40, 0)
        if kind in (ABORT_PIN, POWER):
            case.step("step_wait_program")
        result = case.run_memory(d, mb.MARCH_C_MINUS, 0b11, 0b1111)
        assert result.flags == 0b10
        sw_program(case, base)
        case.expect("exp_mem_flags", d, 0b10)
        if kind in (ABORT_PIN, POWER):
            case.expect("exp_alarm", ALARM_PROGRAM, ALARM_PROGRAM)
    else:
        faults = repairable_faults(rng, domain.configs, 1)
        case.set_faults(d, faults)
        bits = image_for(domain, faults)
        case.repair_table(REPAIR_BASE, [bits if k == d else None for k in range(4)])
        case.fuse(REPAIR_BASE)
        case.step("step_fuse_valid", 1)
        case.step("step_apb_write", REG_REPAIR_BASE, REPAIR_BASE)
        if kind == ABORT_PIN:
            # A program abort aborts every repair session, so a program runs
            case.domains[0] = Domain([mb.MemConfig(512, 16, 0, 2)])
            base, _ = case.memory_program([(0, mb.MARCH_C_MINUS, 0b1, 0b0011, 0x10)], name)
            case.step("step_sw_start", base)
            case.step("step_wait_test_en", 0, 20)
            case.event(0, 1 << VERDICT["ABORT"], "ABORT")
            case.expect("exp_alarm", ALARM_PROGRAM, ALARM_PROGRAM)
        case.step("step_apb_write", REG_REPAIR_REQ, 1 << d)
        case.step("step_disturb", kind, phase, d, 40, 0)
        if cut is not None:
            case.event(d, 1 << VERDICT[cut], "repair_" + cut)
        if kind == ABORT_PIN:
            # The request stays pending through ABORT and is served again
            case.step("step_wait_events", d, 2)
        else:
            if kind in (POR, RST):
                case.step("step_apb_write", REG_REPAIR_BASE, REPAIR_BASE)
            case.step("step_apb_write", REG_REPAIR_REQ, 1 << d)
            case.step("step_wait_events", d, 2 if cut else 1)
        case.step("step_wait_done", 1 << d, 1 << d)
        run = case.run_repair(d, bits)
        assert run.verdict == "PASS"
        case.expect_collars(d)
        case.expect("exp_done", 1 << d, 1 << d)
        if kind == POWER:
            case.expect("exp_alarm", ALARM_REPAIR, ALARM_REPAIR)
    return case


def case_crc(kind, rng):
    case = MemCase(f"mem_crc_{kind}", SMALL)
    d = 3
    domain = case.domains[d]
    if kind == "setup":
        case.set_faults(d, {0: [mb.Transition(7, 4, False)]})
        base, _ = case.memory_program([(d, mb.MARCH_SS, 0b11, 0b0110, 0x10)], "crc")
        assert case.run_memory(d, mb.MARCH_SS, 0b11, 0b0110).flags == 1
        case.step("step_arm_inject", d, INJECT_DELAY)
        sw_program(case, base)
        case.expect("exp_writes", d, EP_MEM_SETUP, 2)
        case.expect("exp_mem_flags", d, 1)
    else:
        faults = repairable_faults(rng, domain.configs, 1)
        case.set_faults(d, faults)
        bits = image_for(domain, faults)
        case.repair_table(REPAIR_BASE, [bits if k == d else None for k in range(4)])
        case.fuse(REPAIR_BASE)
        case.step("step_fuse_valid", 1)
        case.step("step_apb_write", REG_REPAIR_BASE, REPAIR_BASE)
        case.step("step_arm_inject", d, INJECT_DELAY)
        case.step("step_apb_write", REG_REPAIR_REQ, 1 << d)
        case.step("step_wait_events", d, 1)
        assert case.run_repair(d, bits).verdict == "PASS"
        case.expect("exp_writes", d, EP_REPAIR_IMAGE, 2)
        case.expect("exp_writes", d, EP_REPAIR_LEN, 1)
        case.expect_collars(d)
        case.expect("exp_done", 1 << d, 1 << d)
    case.expect("exp_inject_done", 1)
    return case


def case_time(rng):
    plan = [list(p) for p in SMALL]
    plan[0] = [mb.MemConfig(1024, 32, 0, 3)]
    case = MemCase("mem_time", plan)
    base, _ = case.memory_program([(0, mb.MARCH_C_MINUS, 0x1, 0x1, 0x10)], "time")
    result = case.run_memory(0, mb.MARCH_C_MINUS, 0x1, 0x1)
    assert result.cycles == 10246
    case.step("step_measure", 0, result.cycles)
    sw_program(case, base)
    return case


# ============================================================================
# Design review cases
# ============================================================================

def boot_case(name, rng, crc_flip=None, plan=None):
    """Boot with automatic repair of every domain from the parameters."""
    case = MemCase(name, plan or SMALL, boot=True)
    images = []
    for d in range(NUM_DOMAINS):
        faults = repairable_faults(rng, case.domains[d].configs, 1)
        case.set_faults(d, faults)
        images.append(image_for(case.domains[d], faults))
    case.repair_table(BOOT_REPAIR_BASE, images, crc_flip)
    case.fuse(BOOT_REPAIR_BASE)
    return case, images


def case_mr1_boot(rng):
    case, images = boot_case("mem_mr1_boot", rng)
    case.step("step_fuse_valid", 1)
    for d in range(NUM_DOMAINS):
        case.step("step_wait_events", d, 1)
    case.step("step_wait_done", 0xF, 0xF)
    for d in range(NUM_DOMAINS):
        assert case.run_repair(d, images[d]).verdict == "PASS"
        case.expect_collars(d)
    case.step("step_expect_reg", REG_REPAIR_STATUS, 0xFFFFF,
              0xF | sum(VERDICT["PASS"] << 8 + 3 * d for d in range(4)), label="boot")
    sessions = [(d, mb.MARCH_C_MINUS, full_mask(d, SMALL), 0b1001, 0x10) for d in range(4)]
    base, _ = case.memory_program(sessions, "after boot")
    for d in range(NUM_DOMAINS):
        assert case.run_memory(d, mb.MARCH_C_MINUS, full_mask(d, SMALL), 0b1001).flags == 0
        case.expect("exp_mem_flags", d, 0)
    sw_program(case, base)
    case.expect("exp_done", 0xF, 0xF)
    case.expect("exp_no_software_before_done", 1)
    return case


def case_mr1_power(rng):
    """Domain 1 loses power while the head of a key-off program is another
    domain's descriptor, because a head on a powered-down domain is skipped
    NOT_RUN. The fuse shadow is held invalid until domain 1's MEMORY
    descriptor waits at the head behind the pending repair."""
    plan = [[mb.MemConfig(512, 16, 0, 2), SMALL[0][1]]] + SMALL[1:]
    case, images = boot_case("mem_mr1_power", rng, plan=plan)
    case.step("step_fuse_valid", 1)
    case.step("step_wait_done", 0xF, 0xF)
    for d in range(NUM_DOMAINS):
        case.run_repair(d, images[d])

    # Budget 0x18: the first two sessions cannot run together, a repair of
    # weight 8 fits beside either
    sessions = [(0, mb.MARCH_C_MINUS, 0b01, 0b0011, 0x10),
                (2, mb.MARCH_C_MINUS, 0b11, 0b0011, 0x10),
                (1, mb.MARCH_C_MINUS, 0b11, 0b0011, 0x10)]
    base, _ = case.memory_program(sessions, "keyoff")
    case.step("step_apb_write", REG_BUDGET, 0x18)
    case.step("step_apb_write", REG_REPAIR_WEIGHT, 0x08)
    case.step("step_guard_done", 0xF)
    case.step("step_fuse_valid", 0)
    case.step("step_keyoff_program", base)
    case.step("step_wait_test_en", 0, 200)
    case.step("step_power_cycle", 1, 50)
    case.step("step_wait_test_en", 2, 100)
    case.step("step_expect_waiting", 1, 300)
    case.step("step_fuse_valid", 1)
    assert case.run_memory(0, mb.MARCH_C_MINUS, 0b01, 0b0011).flags == 0
    assert case.run_memory(2, mb.MARCH_C_MINUS, 0b11, 0b0011).flags == 0
    case.domains[1].power_down()
    case.run_repair(1, images[1])
    assert case.run_memory(1, mb.MARCH_C_MINUS, 0b11, 0b0011).flags == 0
    case.step("step_wait_program")
    case.expect("exp_done", 0xF, 0xF)
    return case


def case_mr1_rst(rng):
    case, images = boot_case("mem_mr1_rst", rng)
    d = 2
    case.step("step_fuse_valid", 1)
    case.step("step_disturb", RST, PHASE_REPAIR, d, 20, 0)
    case.step("step_wait_done", 0xF, 0xF)
    # Sessions other than d's may have ended, or been cut with their report
    for k in range(NUM_DOMAINS):
        case.run_repair(k, images[k], report=k == d)
        case.expect_collars(k)
    case.expect("exp_done", 0xF, 0xF)
    case.expect("exp_events_any_pass", 0xF & ~(1 << d))
    return case


def case_mr2_fuse_wait(rng):
    case, images = boot_case("mem_mr2_fuse_wait", rng)
    case.step("step_fuse_hold", 3000)
    case.step("step_fuse_valid", 1)
    case.step("step_wait_done", 0xF, 0xF)
    for d in range(NUM_DOMAINS):
        case.run_repair(d, images[d])
        case.expect_collars(d)
    case.expect("exp_fuse_early", 0)
    return case


def case_mr2_crc(rng):
    bad = 2
    case, images = boot_case("mem_mr2_crc", rng, crc_flip={bad: 0x0100_0000})
    case.step("step_fuse_valid", 1)
    case.step("step_wait_done", 0xF & ~(1 << bad), 0xF & ~(1 << bad))
    case.step("step_wait_events", bad, 1)
    for d in range(NUM_DOMAINS):
        if d == bad:
            case.event(d, 1 << VERDICT["ERROR"], "repair_ERROR")
        else:
            case.run_repair(d, images[d])
        case.expect_collars(d)
    for address in (EP_CFG2, EP_REPAIR_IMAGE, EP_REPAIR_LEN, EP_CTRL):
        case.expect("exp_writes", bad, address, 0)
    case.expect("exp_done", 0xF, 0xF & ~(1 << bad))
    case.expect("exp_alarm", ALARM_REPAIR, ALARM_REPAIR)
    case.expect("exp_reg", REG_INT_STATUS, INT_REPAIR_FAIL, INT_REPAIR_FAIL)
    case.expect("exp_reg", REG_REPAIR_STATUS, 0x7 << 8 + 3 * bad, VERDICT["ERROR"] << 8 + 3 * bad)
    return case


def sw_repair_case(name, rng, d):
    case = MemCase(name, SMALL)
    faults = repairable_faults(rng, case.domains[d].configs, 1)
    case.set_faults(d, faults)
    bits = image_for(case.domains[d], faults)
    case.repair_table(REPAIR_BASE, [bits if k == d else None for k in range(4)])
    case.fuse(REPAIR_BASE)
    case.step("step_fuse_valid", 1)
    case.step("step_apb_write", REG_REPAIR_BASE, REPAIR_BASE)
    return case, bits


def case_mr3_rst_keep(rng):
    d = 1
    case, bits = sw_repair_case("mem_mr3_rst_keep", rng, d)
    case.step("step_apb_write", REG_REPAIR_REQ, 1 << d)
    case.step("step_wait_events", d, 1)
    case.step("step_wait_done", 1 << d, 1 << d)
    case.run_repair(d, bits)
    case.step("step_disturb", RST, 0, d, 20, 0)
    case.step("step_expect_reg", REG_REPAIR_STATUS, 1 << d, 1 << d, label="after_rst")
    case.expect_collars(d)
    case.expect("exp_done", 1 << d, 1 << d)
    return case


def case_mr3_pwr_rst(rng):
    d = 1
    case, bits = sw_repair_case("mem_mr3_pwr_rst", rng, d)
    case.step("step_apb_write", REG_REPAIR_REQ, 1 << d)
    case.step("step_wait_events", d, 1)
    case.step("step_wait_done", 1 << d, 1 << d)
    case.run_repair(d, bits)
    case.step("step_disturb", POWER, PHASE_IN_RST, d, 10, 0)
    case.step("step_expect_reg", REG_REPAIR_STATUS, 1 << d, 0, label="after_rst")
    case.domains[d].power_down()
    case.expect_collars(d)
    case.expect("exp_done", 1 << d, 0)
    return case


def case_mr3_pwr_update(rng):
    d = 0
    case, bits = sw_repair_case("mem_mr3_pwr_update", rng, d)
    allowed = 1 << VERDICT["PASS"] | 1 << VERDICT["ERROR"]
    # Power drops from three cycles before the last shift cycle to two after
    # the cycle that follows it, across the update
    shifts = 2 * len(bits)
    for index, offset in enumerate(range(5, 11)):
        case.step("step_apb_write", REG_REPAIR_REQ, 1 << d)
        case.step("step_disturb", POWER, PHASE_UPDATE, d, 10, offset, shifts)
        case.step("step_wait_events", d, index + 1)
        case.step("step_expect_done_port", 1 << d, 0)
        case.event(d, allowed, "repair_cut")
    case.domains[d].power_down()
    case.expect_collars(d)
    case.expect("exp_done", 1 << d, 0)
    return case


def case_mr4_stuck_bit(rng):
    case = MemCase("mem_mr4_stuck_bit", SMALL)
    d = 0
    case.domains[d].rdata_stuck = [(3, 1)]
    case.set("mem_rdata_stuck", d, 1 << 3, 1 << 3)
    base, _ = case.memory_program([(d, mb.MARCH_C_MINUS, 0b11, 0b1111, 0x10)], "stuck")
    result = case.run_memory(d, mb.MARCH_C_MINUS, 0b11, 0b1111)
    assert result.flags == 0b11 and result.overflow
    sw_program(case, base)
    case.expect("exp_mem_flags", d, 0b11)
    return case


def case_mr5_pwr_ended(rng):
    case = MemCase("mem_mr5_pwr_ended", SMALL)
    d = 3
    case.set_faults(d, {0: [mb.StuckAt(5, 6, 0)], 1: [mb.Alias(2, 6)]})
    base, _ = case.memory_program([(d, mb.MARCH_C_MINUS, 0b11, 0b0001, 0x10)], "pwr_ended")
    allowed = 1 << VERDICT["FAIL"] | 1 << VERDICT["ERROR"]
    result = case.run_memory(d, mb.MARCH_C_MINUS, 0b11, 0b0001, allowed=allowed)
    assert result.flags == 0b11
    # The drain of the fail FIFO may be cut by the power loss, so only a
    # prefix of the log is checked
    case.expect("exp_log_prefix", d)
    case.step("step_sw_start", base)
    case.step("step_disturb", POWER, PHASE_ENDED, d, 30, 0)
    case.step("step_wait_program")
    case.expect("exp_mem_flags", d, 0b11)
    return case


def make_cases(seed):
    rng = random.Random(seed)
    cases = [case_geometries(rng), case_big(rng), case_campaign(rng), case_repair(rng),
             case_chain_broken(rng), case_inrun(rng)]
    for phase in (PHASE_MEMORY, PHASE_REPAIR):
        for kind in (ABORT_PIN, POR, RST, POWER):
            cases.append(case_disturb(kind, phase, rng))
    cases += [case_crc("setup", rng), case_crc("image", rng), case_time(rng),
              case_mr1_boot(rng), case_mr1_power(rng), case_mr1_rst(rng),
              case_mr2_fuse_wait(rng), case_mr2_crc(rng), case_mr3_rst_keep(rng),
              case_mr3_pwr_rst(rng), case_mr3_pwr_update(rng), case_mr4_stuck_bit(rng),
              case_mr5_pwr_ended(rng)]
    return cases


def main():
    parser = argparse.ArgumentParser(description="memory BIST top-level cases")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    cases = make_cases(args.seed)
    for case in cases:
        case.write(args.outdir)
    print(f"top_gen_mem: {len(cases)} cases")


if __name__ == "__main__":
    main()
