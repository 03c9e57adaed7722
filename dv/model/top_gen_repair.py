#!/usr/bin/env python3
# ============================================================================
# top_gen_repair.py
# Repair request and memory reset cases from the models
# ============================================================================

import argparse
import os
import random
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_mbist_model as mb  # noqa: E402
import jlb_model as model  # noqa: E402

# top_gen and top_diag import each other, which works only from top_diag's side
import top_diag  # noqa: E402
import top_gen as gen  # noqa: E402
from top_gen import line  # noqa: E402
from memmodel_gen import Domain, fault_fields, register_value  # noqa: E402

NUM_DOMAINS = 4

PASS = 1 << gen.VERDICT["PASS"]
FAIL = 1 << gen.VERDICT["FAIL"]
ABORT = 1 << gen.VERDICT["ABORT"]
ERROR = 1 << gen.VERDICT["ERROR"]
VERDICT_MASK = {"PASS": PASS, "FAIL": FAIL}

# RepairBaseReset of the boot testbench (tb_top_boot.sv)
BOOT_REPAIR_BASE = 0x0001_8000
REPAIR_BASE = 0x0001_C000

# Case kinds of tb_top_repair.svh
BOOT, BOOT_RST, BOOT_PWR, KEEP, STUCK, FLAGS, DISTURB, CRC, INRUN, BUDGET, FAIL_CASE = range(1, 12)
ABORT_PIN, ABORT_SW, POR, RST, POWER = range(1, 6)
TARGET_MEMORY, TARGET_REPAIR = 1, 2

INT_REPAIR_FAIL = 0x40
INT_POWER_RETURN = 0x80
ALARM_REPAIR = 0x4
ALARM_POWER_RETURN = 0x8

MEMORY_WEIGHT = 8
CHAIN_PLANT_LEN = 8

PLAN = [
    [mb.MemConfig(64, 16, 1, 2), mb.MemConfig(32, 8, 0, 1)],
    [mb.MemConfig(48, 12, 0, 3), mb.MemConfig(32, 32, 2, 4)],
    [mb.MemConfig(32, 33, 2, 1), mb.MemConfig(40, 5, 1, 2)],
    [mb.MemConfig(64, 20, 3, 3), mb.MemConfig(16, 64, 0, 4)],
]

# Eight small memories for the stuck read data bit
WIDE = [mb.MemConfig(16, 4 + 7 * m, m % 4, 1 + m % 4) for m in range(8)]


def stuck_faults(rng, configs):
    """One stuck-at cell per memory, each repaired by a spare row."""
    return {m: [mb.StuckAt(rng.randrange(cfg.words), rng.randrange(cfg.width), rng.randrange(2))]
            for m, cfg in enumerate(configs)}


def mem_word0(domain, weight, mem_enable, bg_enable, last):
    return (domain | 1 << 2 | int(last) << 7 | weight << 8 | mem_enable << 16
            | bg_enable << 24)


# ============================================================================
# Case
# ============================================================================

class RepairCase:
    """Programs, repair table, settings and expectations of one case. The
    domains carry the model state from step to step."""

    def __init__(self, name, kind, domain=0, options=(), plan=None):
        self.name = name
        self.plan = plan or PLAN
        self.domains = [Domain(self.plan[d]) for d in range(NUM_DOMAINS)]
        self.image = gen.Image(base=0x1000)
        self.lines = [line("rep_case", [kind, domain] + list(options))]
        self.programs = []
        self.events = [[] for _ in range(NUM_DOMAINS)]
        self.allow_memory = 0
        self.allow_repair = 0
        self.fault_lines = []
        self.unlock = False

    def set(self, key, *values):
        self.lines.append(line(key, values))

    def faults(self, d, faults, slot=0):
        """Faults of domain d from its slot on; the model takes them at once."""
        domain = self.domains[d]
        domain.faults = faults
        for m, cfg in enumerate(domain.configs):
            domain.memories[m] = mb.Memory(cfg, faults.get(m, ()), domain.memories[m].repair)
        for m, fault_list in sorted(faults.items()):
            for fault in fault_list:
                f = fault_fields(fault)
                self.fault_lines.append(line("rep_fault", [slot, d, m, f[0], f[1] | f[2] << 16,
                                                           f[3] | f[4] << 16]))

    def event(self, d, allowed):
        self.events[d].append(allowed)

    # ------------------------------------------------------------------
    # Programs and tables
    # ------------------------------------------------------------------

    def memory_program(self, sessions):
        """sessions: (domain, elements, mem_enable, bg_enable, weight)."""
        index = len(self.programs)
        base = self.image.alloc(64 * len(sessions), f"program {index}")
        for k, (d, elements, mem_enable, bg_enable, weight) in enumerate(sessions):
            words = mb.setup_block(self.domains[d].configs8(), elements)
            setup = self.image.alloc(64, f"setup {index}.{k}")
            for beat in range(8):
                self.image.put64(setup + 8 * beat, words[2 * beat] | words[2 * beat + 1] << 32)
            desc = base + 64 * k
            self.image.put64(desc, mem_word0(d, weight, mem_enable, bg_enable,
                                             k == len(sessions) - 1))
            for w in range(1, 8):
                self.image.put64(desc + 8 * w, setup if w == 2 else 0)
            self.allow_memory |= 1 << d
        self.programs.append(base)
        return base

    def logic_program(self, sessions):
        """LOGIC descriptors of evaluated sessions of the chain plant."""
        index = len(self.programs)
        base = self.image.alloc(64 * len(sessions), f"program {index}")
        for k, s in enumerate(sessions):
            cfg = s.cfg
            seeds = self.image.alloc(16 * cfg.num_seeds, f"seeds {index}.{k}")
            for e, (prpg, mask) in enumerate(s.seeds[:cfg.num_seeds]):
                self.image.put64(seeds + 16 * e, prpg)
                self.image.put64(seeds + 16 * e + 8, mask & 0xFFFF_FFFF)
            goldens = self.image.alloc(8 * cfg.num_windows, f"goldens {index}.{k}")
            for e, golden in enumerate(s.goldens):
                self.image.put64(goldens + 8 * e, golden)
            mask = self.image.alloc(64, f"mask {index}.{k}")
            for w in range(8):
                self.image.put64(mask + 8 * w, model.bits_to_int(s.static_mask[64 * w:64 * w + 64]))
            desc = base + 64 * k
            self.image.put64(desc, gen.desc_word0(s.domain, cfg, s.weight,
                                                  k == len(sessions) - 1))
            self.image.put64(desc + 8, cfg.window & 0xFFFF)
            self.image.put64(desc + 16, seeds)
            self.image.put64(desc + 24, goldens)
            self.image.put64(desc + 32, mask)
            for w in range(5, 8):
                self.image.put64(desc + 8 * w, 0)
        self.programs.append(base)
        return base

    def repair_table(self, base, crc_flip=None):
        """Table of the images that cover each domain's faults."""
        crc_flip = crc_flip or {}
        bits = []
        for d in range(NUM_DOMAINS):
            image = self.domains[d].repair_image()
            entry = mb.repair_entry(image, reserved_fill=0x40 + d, crc_flip=crc_flip.get(d, 0))
            checked = entry[0:4] + entry[mb.REPAIR_IMAGE_OFFSET:]
            good = zlib.crc32(checked) == int.from_bytes(entry[4:8], "little")
            assert good == (crc_flip.get(d, 0) == 0)
            for k in range(0, mb.REPAIR_ENTRY_BYTES, 8):
                self.image.put64(base + mb.REPAIR_ENTRY_BYTES * d + k,
                                 int.from_bytes(entry[k:k + 8], "little"))
            bits.append(image)
        self.set("rep_fuse", base, base + NUM_DOMAINS * mb.REPAIR_ENTRY_BYTES - 1)
        self.allow_repair = 0xF
        return bits

    # ------------------------------------------------------------------
    # Model steps
    # ------------------------------------------------------------------

    def repair(self, d, bits, report=True):
        run = self.domains[d].load(bits)
        if report:
            self.event(d, VERDICT_MASK[run.verdict])
        return run

    def memory(self, d, elements, mem_enable, bg_enable, allowed=None):
        result = self.domains[d].run(elements, mem_enable, bg_enable)
        self.event(d, allowed or VERDICT_MASK[result.verdict])
        return result

    def expect_collars(self, d):
        for m in range(len(self.domains[d].configs)):
            self.set("rep_collar", d, m, register_value(self.domains[d].memories[m].repair))

    def expect_status(self, done, pending=0, verdicts=None, verdict_mask=0xF):
        """REPAIR_STATUS: DONE and PENDING, and the verdicts of the domains in
        verdict_mask."""
        mask = 0xFF
        value = done | pending << 4
        for d in range(NUM_DOMAINS):
            if verdict_mask >> d & 1:
                mask |= 7 << (8 + 3 * d)
                value |= (verdicts or {}).get(d, 0) << (8 + 3 * d)
        self.set("rep_status", mask, value)
        self.set("rep_done", done)

    # ------------------------------------------------------------------
    # Files
    # ------------------------------------------------------------------

    def write(self, directory):
        self.image.write(os.path.join(directory, f"{self.name}.mem"))
        with open(os.path.join(directory, f"{self.name}.cfg"), "w") as f:
            f.write(line("program_base", [self.programs[0] if self.programs else 0x1000]))
            for low, high, label in self.image.regions:
                f.write(line("region", [low, high], label.replace(" ", "_")))
            f.write(line("plant", [1, CHAIN_PLANT_LEN]))
            for d, domain in enumerate(self.domains):
                for m, cfg in enumerate(domain.configs):
                    f.write(line("rep_geometry", [d, m, cfg.words, cfg.width, cfg.col_bits,
                                                  cfg.latency]))
                if domain.chain_fault is not None:
                    f.write(line("rep_chain", [d] + list(domain.chain_fault)))
                if domain.rdata_stuck:
                    f.write(line("rep_stuck", [d] + domain.stuck_fields()))
            f.write(line("rep_allow", [self.allow_memory, self.allow_repair]))
            for index, base in enumerate(self.programs):
                f.write(line("rep_program", [index, base]))
            f.writelines(self.fault_lines)
            f.writelines(self.lines)
            for d in range(NUM_DOMAINS):
                for allowed in self.events[d]:
                    f.write(line("rep_event", [d, allowed]))
            f.write(line("end"))
        with open(os.path.join(directory, f"{self.name}.exp"), "w") as f:
            f.write(line("end"))
        if self.unlock:
            top_diag.write_auth_table(os.path.join(directory, f"{self.name}.auth"),
                                      [self.rng.getrandbits(80)], self.rng)


# ============================================================================
# Review findings
# ============================================================================

def boot_case(name, rng, kind, domain=0, options=(), crc_flip=None):
    case = RepairCase(name, kind, domain, options)
    for d in range(NUM_DOMAINS):
        case.faults(d, stuck_faults(rng, case.plan[d]))
    bits = case.repair_table(BOOT_REPAIR_BASE, crc_flip)
    return case, bits


def case_mr1_boot(rng):
    case, bits = boot_case("rep_mr1_boot", rng, BOOT, options=[0, 1])
    for d in range(NUM_DOMAINS):
        case.repair(d, bits[d])
        case.expect_collars(d)
        case.set("rep_updates", d, 1)
    case.expect_status(0xF, 0, {d: 1 for d in range(NUM_DOMAINS)})
    case.set("rep_alarm", 0xF, 0)
    return case


def case_mr1_rst(rng):
    case, bits = boot_case("rep_mr1_rst", rng, BOOT_RST, 3, [10, 20])
    for d in range(NUM_DOMAINS):
        case.repair(d, bits[d])
        case.expect_collars(d)
        case.set("rep_updates", d, 1)
    case.expect_status(0xF, 0, {d: 1 for d in range(NUM_DOMAINS)})
    return case


def case_mr1_power(rng):
    march = mb.MARCH_C_MINUS
    case, bits = boot_case("rep_mr1_power", rng, BOOT_PWR, 1, [0, 50, 2, 300])
    for d in range(NUM_DOMAINS):
        case.repair(d, bits[d])
    case.memory_program([(0, march, 0x3, 0x3, 0x20), (2, march, 0x3, 0x3, 0x20),
                         (1, march, 0x3, 0x3, 0x10)])
    case.set("rep_budget", 0x30)

    # Domain 1 loses its repair while domain 0 runs, and is repaired again
    # before its own MEMORY session
    case.domains[1].power_down()
    case.memory(0, march, 0x3, 0x3)
    case.memory(2, march, 0x3, 0x3)
    case.repair(1, bits[1])
    result = case.memory(1, march, 0x3, 0x3)
    assert result.verdict == "PASS"
    for d in range(NUM_DOMAINS):
        case.expect_collars(d)
    case.set("rep_updates", 1, 2)
    case.expect_status(0xF, 0, {d: 1 for d in range(NUM_DOMAINS)})
    case.set("rep_int", INT_POWER_RETURN, INT_POWER_RETURN)
    case.set("rep_alarm", 0xF, ALARM_POWER_RETURN)
    case.set("rep_result", gen.PROG_RESULT["PASS"])
    return case


def case_mr2_fuse(rng):
    case, bits = boot_case("rep_mr2_fuse", rng, BOOT, options=[2000, 0])
    for d in range(NUM_DOMAINS):
        case.repair(d, bits[d])
        case.expect_collars(d)
    case.expect_status(0xF, 0, {d: 1 for d in range(NUM_DOMAINS)})
    return case


def case_mr2_crc(rng):
    bad = 2
    case, bits = boot_case("rep_mr2_crc", rng, BOOT, options=[0, 0], crc_flip={bad: 0x0001_0000})
    for d in range(NUM_DOMAINS):
        if d == bad:
            case.event(d, ERROR)
            case.set("rep_silent", 1 << bad)
            case.set("rep_updates", d, 0)
        else:
            case.repair(d, bits[d])
            case.set("rep_updates", d, 1)
        case.expect_collars(d)
    done = 0xF & ~(1 << bad)
    case.expect_status(done, 0, {d: 4 if d == bad else 1 for d in range(NUM_DOMAINS)})
    case.set("rep_int", INT_REPAIR_FAIL, INT_REPAIR_FAIL)
    case.set("rep_alarm", ALARM_REPAIR | ALARM_POWER_RETURN, ALARM_REPAIR)
    return case


def sw_case(name, rng, kind, domain, options):
    case = RepairCase(name, kind, domain, options)
    for d in range(NUM_DOMAINS):
        case.faults(d, stuck_faults(rng, case.plan[d]))
    bits = case.repair_table(REPAIR_BASE)
    case.set("rep_table", REPAIR_BASE)
    return case, bits


def case_mr3(rng, name, variant, d, offsets=4):
    case, bits = sw_case(name, rng, KEEP, d, [variant, 30, offsets])
    first = case.repair(d, bits[d], report=False)
    if variant == 2:
        # Cut around the update strobe: each report may come as PASS or ERROR
        for _ in range(offsets + 1):
            case.event(d, PASS | ERROR)
    else:
        case.event(d, VERDICT_MASK[first.verdict])
    if variant != 0:
        case.domains[d].power_down()
    case.repair(d, bits[d])
    case.expect_collars(d)
    if variant != 2:
        case.set("rep_updates", d, 2)
    case.expect_status(1 << d, 0, {d: 1}, 1 << d)
    return case


def stuck_bit0_fails(configs):
    """Failing reads of March C- over solid and row stripe with read data
    bit 0 stuck at 1: every read that expects a 0 in bit 0 fails. The reads
    of each word expect B(a) three times and its inverse twice."""
    fails = 0
    for cfg in configs:
        for a in range(cfg.words):
            row = a >> cfg.col_bits
            for b in (0, row % 2):
                fails += 3 if b == 0 else 2
    return fails


def case_mr4_stuck(rng):
    d = 3
    plan = [PLAN[0], PLAN[1], PLAN[2], WIDE]
    case = RepairCase("rep_mr4_stuck", STUCK, d, plan=plan)
    case.domains[d].rdata_stuck = [(0, 1)]
    case.unlock = True
    case.rng = random.Random(rng.getrandbits(32))
    case.memory_program([(d, mb.MARCH_C_MINUS, 0xFF, 0x5, MEMORY_WEIGHT)])
    result = case.memory(d, mb.MARCH_C_MINUS, 0xFF, 0x5)
    assert result.flags == 0xFF and result.fail_reads == stuck_bit0_fails(WIDE)
    case.set("rep_flags", d, result.flags)
    case.set("rep_count", d, result.fail_reads)
    case.set("rep_result", gen.PROG_RESULT["FAIL"])
    case.expect_status(0, 0)
    return case


def case_mr5_pwr_ended(rng):
    d = 2
    case = RepairCase("rep_mr5_pwr_ended", FLAGS, d)
    elements = mb.MARCH_C_MINUS
    case.memory_program([(d, elements, 0x3, 0x1, MEMORY_WEIGHT)])
    case.faults(d, {0: [mb.StuckAt(5, 3, 1)]}, slot=0)
    first = case.memory(d, elements, 0x3, 0x1)
    case.faults(d, {1: [mb.StuckAt(9, 2, 0)]}, slot=1)
    second = case.domains[d].run(elements, 0x3, 0x1)
    case.event(d, FAIL | ERROR)
    assert first.flags != second.flags and second.flags != 0
    case.lines[0] = line("rep_case", [FLAGS, d, first.flags, 40])
    case.set("rep_flags", d, second.flags)
    case.expect_status(0, 0)
    return case


# ============================================================================
# Aborts and resets in mid-session, CRC errors, in-run test, requests
# ============================================================================

DISTURB_NAMES = {ABORT_PIN: "abort_pin", ABORT_SW: "abort_sw", POR: "por", RST: "rst",
                 POWER: "pwr"}
DISTURB_HOLD = {ABORT_PIN: 50, ABORT_SW: 0, POR: 20, RST: 20, POWER: 40}


def case_disturb(rng, kind, target):
    march = mb.MARCH_C_MINUS
    if target == TARGET_MEMORY:
        d = 1
        name = f"rep_{DISTURB_NAMES[kind]}_mem"
        case, bits = sw_case(name, rng, DISTURB, d, [target, kind, 100, DISTURB_HOLD[kind]])
        case.memory_program([(d, march, 0x3, 0x3, MEMORY_WEIGHT)])
        case.domains[d].faults = {}
        for m, cfg in enumerate(case.domains[d].configs):
            case.domains[d].memories[m] = mb.Memory(cfg)
        case.fault_lines = [x for x in case.fault_lines if x.split()[2] != f"{d:x}"]
        if kind in (ABORT_PIN, ABORT_SW):
            case.event(d, ABORT)
        elif kind == POWER:
            case.event(d, ERROR)
        case.memory(d, march, 0x3, 0x3)
        case.expect_status(0, 0)
        case.set("rep_result", gen.PROG_RESULT["PASS"])
        if kind == POWER:
            case.set("rep_alarm", ALARM_POWER_RETURN | ALARM_REPAIR, ALARM_POWER_RETURN)
        return case

    d = 2
    other = 3
    name = f"rep_{DISTURB_NAMES[kind]}_rep"
    case, bits = sw_case(name, rng, DISTURB, d, [target, kind, 40, DISTURB_HOLD[kind]])
    case.memory_program([(other, march, 0x3, 0x3, MEMORY_WEIGHT)])
    case.domains[other].faults = {}
    for m, cfg in enumerate(case.domains[other].configs):
        case.domains[other].memories[m] = mb.Memory(cfg, (), case.domains[other].memories[m].repair)
    case.fault_lines = [x for x in case.fault_lines if x.split()[2] != f"{other:x}"]
    if kind in (ABORT_PIN, ABORT_SW):
        case.event(other, ABORT)
        case.event(d, ABORT)
        case.set("rep_result", gen.PROG_RESULT["ABORTED"])
        case.set("rep_int", INT_REPAIR_FAIL, 0)
        case.set("rep_alarm", ALARM_REPAIR, 0)
    elif kind == POWER:
        case.memory(other, march, 0x3, 0x3)
        case.event(d, ERROR)
        case.domains[d].power_down()
        case.set("rep_result", gen.PROG_RESULT["PASS"])
        case.set("rep_int", INT_REPAIR_FAIL | INT_POWER_RETURN,
                 INT_REPAIR_FAIL | INT_POWER_RETURN)
        case.set("rep_alarm", ALARM_REPAIR | ALARM_POWER_RETURN,
                 ALARM_REPAIR | ALARM_POWER_RETURN)
    else:
        case.set("rep_alarm", ALARM_REPAIR | ALARM_POWER_RETURN, 0)
    case.repair(d, bits[d])
    case.expect_collars(d)
    case.set("rep_updates", d, 1)
    case.expect_status(1 << d, 0, {d: 1}, 1 << d)
    return case


def case_crc(rng, target):
    if target == TARGET_MEMORY:
        d = 0
        case = RepairCase("rep_crc_setup", CRC, d, [target])
        case.memory_program([(d, mb.MARCH_C_MINUS, 0x3, 0x2, MEMORY_WEIGHT)])
        case.memory(d, mb.MARCH_C_MINUS, 0x3, 0x2)
        case.set("rep_result", gen.PROG_RESULT["PASS"])
        case.expect_status(0, 0)
        return case
    d = 3
    case, bits = sw_case("rep_crc_image", rng, CRC, d, [target])
    case.repair(d, bits[d])
    case.expect_collars(d)
    case.set("rep_updates", d, 1)
    case.expect_status(1 << d, 0, {d: 1}, 1 << d)
    return case


def case_inrun(rng, tables):
    d = 1
    case = RepairCase("rep_inrun", INRUN, d)
    plant = gen.ChainPlant(CHAIN_PLANT_LEN)
    logic = gen.Case("rep_inrun_logic", plant, tables)
    sessions = []
    for k in (0, 2, 3):
        cfg = model.SessionCfg(patterns=6, chain_len=CHAIN_PLANT_LEN, window=2, reseed=2)
        s = gen.Session(k, cfg, gen.random_seeds(rng, cfg.num_seeds, True),
                        np.zeros(gen.NUM_CHAINS, dtype=np.uint8))
        logic.evaluate(s)
        sessions.append(s)

    # A wrong golden on domain 2 gives a FAIL that must stay in its VERDICT
    sessions[1].goldens = [int(g) for g in sessions[1].goldens]
    sessions[1].goldens[0] ^= 1
    case.logic_program(sessions)
    for s, verdict in zip(sessions, (PASS, FAIL, PASS)):
        case.event(s.domain, verdict)
    case.memory_program([(d, mb.MARCH_C_MINUS, 0x3, 0x9, MEMORY_WEIGHT)])
    case.memory(d, mb.MARCH_C_MINUS, 0x3, 0x9)
    case.set("rep_result", gen.PROG_RESULT["PASS"])
    case.expect_status(0, 0)
    return case


def case_budget(rng):
    budget, weight = 0x30, 0x18
    case, bits = sw_case("rep_budget", rng, BUDGET, 0, [300, weight, budget // weight])
    case.domains[0].faults = {}
    for m, cfg in enumerate(case.domains[0].configs):
        case.domains[0].memories[m] = mb.Memory(cfg)
    case.fault_lines = [x for x in case.fault_lines if x.split()[2] != "0"]
    case.memory_program([(0, mb.MARCH_C_MINUS, 0x3, 0x3, budget)])
    case.set("rep_budget", budget)
    case.memory(0, mb.MARCH_C_MINUS, 0x3, 0x3)
    for d in (1, 0, 2, 3):
        case.repair(d, bits[d])
    for d in range(NUM_DOMAINS):
        case.expect_collars(d)
        case.set("rep_updates", d, 1)
    case.expect_status(0xF, 0, {d: 1 for d in range(NUM_DOMAINS)})
    return case


def case_fail_alarm(rng):
    d, p = 2, 0
    case, bits = sw_case("rep_fail_alarm", rng, FAIL_CASE, d, [p, 40])
    domain = case.domains[d]
    domain.chain_fault = (1, 10, 0)
    domain.chain = mb.Chain(domain.chain.length, broken=10)
    first = case.repair(d, bits[d])
    assert first.verdict == "FAIL"
    case.repair(p, bits[p])
    case.domains[p].power_down()
    case.repair(p, bits[p])
    domain.chain = mb.Chain(domain.chain.length)
    case.repair(d, bits[d])
    for k in (d, p):
        case.expect_collars(k)
    case.set("rep_updates", d, 1)
    case.set("rep_updates", p, 2)
    case.expect_status(1 << d | 1 << p, 0, {d: 1, p: 1}, 1 << d | 1 << p)
    case.set("rep_int", INT_REPAIR_FAIL | INT_POWER_RETURN, 0)
    case.set("rep_alarm", ALARM_REPAIR | ALARM_POWER_RETURN, 0)
    return case


def make_cases(seed):
    rng = random.Random(seed)
    tables = model.load_tables(None)
    cases = [
        case_mr1_boot(rng),
        case_mr1_rst(rng),
        case_mr1_power(rng),
        case_mr2_fuse(rng),
        case_mr2_crc(rng),
        case_mr3(rng, "rep_mr3_rst_keep", 0, 0),
        case_mr3(rng, "rep_mr3_pwr_rst", 1, 1),
        case_mr3(rng, "rep_mr3_pwr_update", 2, 2),
        case_mr4_stuck(rng),
        case_mr5_pwr_ended(rng),
    ]
    for target in (TARGET_MEMORY, TARGET_REPAIR):
        for kind in (ABORT_PIN, ABORT_SW, POR, RST, POWER):
            cases.append(case_disturb(rng, kind, target))
    cases += [case_crc(rng, TARGET_MEMORY), case_crc(rng, TARGET_REPAIR),
              case_inrun(rng, tables), case_budget(rng), case_fail_alarm(rng)]
    return cases


def main():
    parser = argparse.ArgumentParser(description="repair and memory reset cases")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    cases = make_cases(args.seed)
    for case in cases:
        case.write(args.outdir)
    print(f"top_gen_repair: {len(cases)} cases")


if __name__ == "__main__":
    main()
