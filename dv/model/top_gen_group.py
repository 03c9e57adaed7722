#!/usr/bin/env python3
# ============================================================================
# top_gen_group.py
# Group session cases and per-member expectations
# ============================================================================

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_mbist_model as mb  # noqa: E402
import jlb_model as model  # noqa: E402

# top_gen and top_diag import each other, which works only from top_diag's side
import top_diag  # noqa: E402,F401
import top_gen as gen  # noqa: E402
from top_gen import line  # noqa: E402
import top_gen_mem as tgm  # noqa: E402

NUM_DOMAINS = 4
HS_TIMEOUT = 0x80

KIND_LOGIC = 0
KIND_MEMORY = 1

# Table kinds of the AXI read check
TABLE_SEEDS = 1
TABLE_GOLDENS = 2
TABLE_MASK = 3
TABLE_SETUP = 4


def members_of(mask):
    return [d for d in range(NUM_DOMAINS) if mask >> d & 1]


def cfg0_word(cfg):
    return ((cfg.reseed & 0xFF) << 24 | int(cfg.launch_shift) << 22
            | int(cfg.window_reset) << 21 | (cfg.settle & 3) << 19
            | ((cfg.divider - 1) & 7) << 16 | ((cfg.chain_len - 1) & 0xFF) << 8)


def cfg1_word(cfg):
    return (cfg.window & 0xFFFF) << 16 | (cfg.patterns & 0xFFFF)


def mask_words(static_mask):
    return [model.bits_to_int(static_mask[32 * k:32 * (k + 1)]) for k in range(16)]


def start_word(tag, kind, mem_enable=0, bg_enable=0):
    return (bg_enable & 0xF) << 24 | (mem_enable & 0xFF) << 16 | (tag & 0xFF) << 8 | kind << 1 | 1


# ============================================================================
# Group link expectations
# ============================================================================

class GroupWrites:
    """What every member of one group session must apply from the group
    stream: configuration, mask or setup block, seeds, goldens, START and GO."""

    def __init__(self, ident, members, kind, start, cfg_words, block, seeds=(), goldens=()):
        self.ident = ident
        self.members = members
        self.kind = kind
        self.start = start
        self.cfg_words = cfg_words
        self.block = block
        self.seeds = list(seeds)
        self.goldens = list(goldens)

    def lines(self):
        out = [line("gexp_session", [self.ident, self.members, self.kind, self.start,
                                     len(self.seeds), len(self.goldens)])]
        out.append(line("gexp_cfg", [self.ident] + list(self.cfg_words)))
        for k, word in enumerate(self.block):
            out.append(line("gexp_block", [self.ident, k, word]))
        for k, (prpg, mask) in enumerate(self.seeds):
            out.append(line("gexp_seed", [self.ident, k, prpg, mask & 0xFFFF_FFFF]))
        for k, golden in enumerate(self.goldens):
            out.append(line("gexp_golden", [self.ident, k, golden]))
        return out


# ============================================================================
# LOGIC group cases
# ============================================================================

class Group:
    """One group descriptor. Each member runs its own session, kept in
    sessions, with the fault of faults[d] if any."""

    def __init__(self, members, cfg, seeds, static_mask, weight=1, faults=None, domain=None):
        self.members = members
        self.cfg = cfg
        self.seeds = seeds
        self.static_mask = static_mask
        self.weight = weight
        self.faults = faults or {}
        self.domain = members_of(members)[0] if domain is None else domain
        self.sessions = []


class GroupCase(gen.Case):
    """Program of single and group descriptors in order, each with tables of
    its own, so the AXI reads of every descriptor can be counted apart."""

    def __init__(self, name, plant, tables):
        super().__init__(name, plant, tables)
        self.entries = []
        self.group_settings = []
        self.pairs = []
        self.axi_pairs = []

    def gset(self, key, *values, label="-"):
        self.group_settings.append(line(key, values, label))

    def single(self, domain, cfg, seeds, static_mask, weight=1, fault=None, shared=None):
        session = self.add(gen.Session(domain, cfg, seeds, static_mask, weight=weight,
                                       fault=fault, shared=shared))
        self.entries.append(("single", session))
        return session

    def group(self, group):
        for d in members_of(group.members):
            group.sessions.append(self.add(gen.Session(
                d, group.cfg, group.seeds, group.static_mask, weight=group.weight,
                fault=group.faults.get(d), shared=group)))
        self.entries.append(("group", group))
        return group

    def alone(self, group, d):
        """The group's descriptor run alone on member d, with its fault."""
        session = self.single(d, group.cfg, group.seeds, group.static_mask, group.weight,
                              group.faults.get(d), shared=group)
        group_index = self._index_of(d, next(s for s in group.sessions if s.domain == d))
        self.pairs.append((d, group_index, self._index_of(d, session)))
        entry_of = {id(entry): k for k, (_, entry) in enumerate(self.entries)}
        self.axi_pairs.append((entry_of[id(group)], entry_of[id(session)]))
        return session

    def cfg_words(self, session):
        """EP_CFG0 to EP_CFG2 as the group context writes them."""
        return [cfg0_word(session.cfg), cfg1_word(session.cfg), HS_TIMEOUT]

    def _index_of(self, d, session):
        return [s for s in self.sessions if s.domain == d].index(session)

    def evaluate_all(self):
        for session in self.sessions:
            if session.goldens is None:
                self.evaluate(session)
        for kind, entry in self.entries:
            if kind == "group":
                goldens = [list(s.goldens) for s in entry.sessions]
                assert all(g == goldens[0] for g in goldens), "members disagree on goldens"
        for d, group_index, solo_index in self.pairs:
            runs = [s for s in self.sessions if s.domain == d]
            first, second = runs[group_index], runs[solo_index]
            assert first.verdict == second.verdict
            assert getattr(first, "fail_entries", []) == getattr(second, "fail_entries", [])

    def write(self, directory, program_base=0x1000):
        image = self.image_class(base=program_base)
        count = len(self.entries)
        desc_base = image.alloc(64 * count, "descriptors")
        tables = []
        group_lines = []
        tag = 0
        for k, (kind, entry) in enumerate(self.entries):
            first = entry.sessions[0] if kind == "group" else entry
            cfg = first.cfg
            table_addrs = image.put_tables(first, k)
            seed_addr, golden_addr, mask_addr = table_addrs
            tables += [(k, TABLE_SEEDS, seed_addr, 16 * cfg.num_seeds),
                       (k, TABLE_GOLDENS, golden_addr, 8 * cfg.num_windows),
                       (k, TABLE_MASK, mask_addr, 64)]

            word0 = gen.desc_word0(entry.domain, cfg, entry.weight, k == count - 1)
            tag = tag % 255 + 1
            if kind == "group":
                word0 |= (entry.members & 0xF) << 56
                writes = GroupWrites(k, entry.members, KIND_LOGIC, start_word(tag, KIND_LOGIC),
                                     self.cfg_words(first),
                                     mask_words(first.static_mask),
                                     first.seeds[:cfg.num_seeds], first.goldens)
                group_lines += writes.lines()
            image.put_descriptor(desc_base + 64 * k, word0, cfg, table_addrs)
        image.write(os.path.join(directory, f"{self.name}.mem"))

        with open(os.path.join(directory, f"{self.name}.cfg"), "w") as f:
            f.writelines(image.program_lines(desc_base))
            f.write(line("hs_timeout", [HS_TIMEOUT]))
            for key, fields, label in self.settings:
                f.write(line(key, fields, label))
            per_domain = [0] * NUM_DOMAINS
            for s in self.sessions:
                if s.fault is not None:
                    net, value = s.fault
                    f.write(line("fault", [s.domain, per_domain[s.domain], net, value],
                                 f"u_plant{s.domain}.{self.plant.net_names[net]}"))
                per_domain[s.domain] += 1
            f.write(line("end"))

        with open(os.path.join(directory, f"{self.name}.exp"), "w") as f:
            for k, s in enumerate(self.sessions):
                f.write(line("session", [k, s.domain, gen.VERDICT[s.verdict], s.detected,
                                         s.cfg.patterns, model.pattern_cycles(s.cfg)], s.verdict))
                f.writelines(self.faillog_lines(s))
            alarm = any(s.verdict != "PASS" for s in self.sessions)
            result = self.result or ("FAIL" if alarm else "PASS")
            f.write(line("alarm", [int(alarm or result != "PASS")]))
            f.write(line("result", [gen.PROG_RESULT[result]], result))
            f.write(line("end"))

        with open(os.path.join(directory, f"{self.name}.gcfg"), "w") as f:
            f.writelines(self.group_settings)
            for entry, kind, low, size in tables:
                f.write(line("group_table", [entry, kind, low, low + size - 1, size]))
            for d, group_index, solo_index in self.pairs:
                f.write(line("group_pair", [d, group_index, solo_index]))
            for group_entry, single_entry in self.axi_pairs:
                f.write(line("group_axi_pair", [group_entry, single_entry]))
            f.writelines(group_lines)
            f.write(line("end"))


# ============================================================================
# Cases
# ============================================================================

def failing_fault(gate_plant, tables, cfg, seeds, static_mask, rng, max_windows=8):
    """A sampled stuck-at fault that fails the session in 1 to max_windows
    windows, so the whole log fits the fail FIFO."""
    probe = gen.Case("probe", gate_plant, tables)
    for candidate in gate_plant.sample_faults(rng, 200):
        trial = probe.add(gen.Session(0, cfg, seeds, static_mask, fault=candidate))
        probe.evaluate(trial)
        if trial.verdict == "FAIL" and 1 <= len(trial.fail_entries) <= max_windows:
            return candidate
    raise RuntimeError("no fault with a short fail log")


def make_logic_cases(gate_plant, chain_plant, tables, rng):
    cases = []
    length = gate_plant.chain_len

    def gate_case(name):
        case = GroupCase(name, gate_plant, tables)
        case.set("plant", 0, length)
        case.set("trigger", 1)
        case.set("budget", 16)
        return case

    # Two members, domain field naming a domain outside the mask, then the
    # same descriptor alone on a member
    case = gate_case("group_two")
    cfg = model.SessionCfg(patterns=8, chain_len=length, settle=1, window=4, reseed=2)
    group = case.group(Group(0b0110, cfg, gen.random_seeds(rng, cfg.num_seeds, True),
                             gen.xprone_mask(), domain=3))
    case.alone(group, 1)
    cases.append(case)

    # Three members, a fault in member 3 only, diagnosis windows, then the
    # descriptor alone on every member with the same fault
    case = gate_case("group_three")
    cfg = model.SessionCfg(patterns=8, chain_len=length, window=1, reseed=4, window_reset=True)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    fault = failing_fault(gate_plant, tables, cfg, seeds, gen.xprone_mask(), rng)
    group = case.group(Group(0b1011, cfg, seeds, gen.xprone_mask(), faults={3: fault}))
    for d in members_of(0b1011):
        case.alone(group, d)
    cases.append(case)

    # Four members, cumulative windows, divider 2 and settle 2, a fault in
    # member 0 only
    case = gate_case("group_four")
    cfg = model.SessionCfg(patterns=12, chain_len=length, divider=2, settle=2, window=2, reseed=3)
    seeds = gen.random_seeds(rng, cfg.num_seeds, True)
    fault = failing_fault(gate_plant, tables, cfg, seeds, gen.xprone_mask(), rng)
    case.group(Group(0b1111, cfg, seeds, gen.xprone_mask(), weight=2, faults={0: fault}))
    cases.append(case)

    # Group of two beside sessions of the other domains, a failing member
    # whose fail FIFO is drained while the group runs, short status timeout
    case = gate_case("group_beside")
    other = model.SessionCfg(patterns=20, chain_len=length, window=5, reseed=1)
    case.single(3, other, gen.random_seeds(rng, other.num_seeds, True), gen.xprone_mask())
    cfg = model.SessionCfg(patterns=16, chain_len=length, window=1, reseed=2, window_reset=True)
    seeds = gen.random_seeds(rng, cfg.num_seeds)
    fault = failing_fault(gate_plant, tables, cfg, seeds, gen.xprone_mask(), rng)
    case.group(Group(0b0011, cfg, seeds, gen.xprone_mask(), faults={1: fault}))
    short = model.SessionCfg(patterns=10, chain_len=length, window=2, reseed=1)
    case.single(2, short, gen.random_seeds(rng, short.num_seeds, True), gen.xprone_mask())
    case.single(3, short, gen.random_seeds(rng, short.num_seeds, True), gen.xprone_mask())
    case.single(2, short, gen.random_seeds(rng, short.num_seeds, True), gen.xprone_mask())
    case.set("status_timeout", 0x80)
    cases.append(case)

    # Acceptance: four members at L = 32, D = 1, R = 1, windows of one
    # pattern, isolation acknowledgements of different delays, then the same
    # four sessions one per domain for the load comparison
    for settle, limit in ((0, 85), (2, 75)):
        case = GroupCase(f"group_load_s{settle}", chain_plant, tables)
        case.set("plant", 1, chain_plant.chain_len)
        case.set("trigger", 1)
        case.set("budget", 16)
        cfg = model.SessionCfg(patterns=48, chain_len=chain_plant.chain_len, divider=1,
                               settle=settle, window=1, reseed=1, window_reset=True)
        seeds = gen.random_seeds(rng, cfg.num_seeds, True)
        static_mask = np.zeros(gen.NUM_CHAINS, dtype=np.uint8)
        group = case.group(Group(0b1111, cfg, seeds, static_mask))
        for d in range(NUM_DOMAINS):
            case.single(d, cfg, seeds, static_mask, shared=group)
        for d, delay in enumerate((3, 41, 12, 77)):
            case.gset("group_iso_delay", d, delay)
        # Phases are the first and second session of every domain
        case.gset("group_load", 0, 1, limit, 1, 3, cfg.patterns)
        case.gset("group_stalls", 0)
        case.set("watchdog", 600000)
        cases.append(case)

    for case in cases:
        case.evaluate_all()
        print(f"top_gen_group: {case.name}: {len(case.sessions)} member and single sessions",
              flush=True)
    return cases


# ============================================================================
# MEMORY group case
# ============================================================================

def make_memory_case():
    """Group {0, 2} of identical memories with a fault in member 2 only,
    then the same descriptor alone on each member."""
    members = 0b0101
    plan = [list(tgm.SMALL[0]), list(tgm.SMALL[1]), list(tgm.SMALL[0]), list(tgm.SMALL[3])]
    case = tgm.MemCase("group_memory", plan)
    case.set_faults(2, {1: [mb.StuckAt(5, 3, 1)], 0: [mb.Transition(9, 2, True)]})
    elements = mb.MARCH_C_MINUS
    mem_enable = tgm.full_mask(0, plan)
    bg_enable = 0b0101
    words = mb.setup_block(case.domains[0].configs8(), elements)
    assert words == mb.setup_block(case.domains[2].configs8(), elements)

    entries = [(members, 1), (0b0001, 0), (0b0100, 2)]
    base = case.image.alloc(64 * len(entries), "program group")
    group_lines = []
    tables = []
    for k, (mask, domain) in enumerate(entries):
        setup = case.image.alloc(64, f"setup {k}")
        for beat in range(8):
            case.image.put64(setup + 8 * beat, words[2 * beat] | words[2 * beat + 1] << 32)
        word0 = tgm.mem_desc_word0(domain if mask != members else 3, 0x10, mem_enable,
                                   bg_enable, k == len(entries) - 1)
        if mask == members:
            word0 |= members << 56
            group_lines += GroupWrites(k, members, KIND_MEMORY,
                                       start_word(k + 1, KIND_MEMORY, mem_enable, bg_enable),
                                       [0, 0, HS_TIMEOUT], words).lines()
        case.image.put64(base + 64 * k, word0)
        for w in range(1, 8):
            case.image.put64(base + 64 * k + 8 * w, setup if w == 2 else 0)
        tables.append((k, TABLE_SETUP, setup, 64))
    case.programs["group"] = base

    flags = {}
    for mask, _ in entries:
        for d in members_of(mask):
            flags[d] = case.run_memory(d, elements, mem_enable, bg_enable).flags
    assert flags[0] == 0 and flags[2] != 0
    case.step("step_apb_write", 0x028, HS_TIMEOUT)
    tgm.sw_program(case, base, weight_budget=0x40)
    for d in members_of(members):
        case.expect("exp_mem_flags", d, flags[d])
    case.expect("exp_alarm", tgm.ALARM_PROGRAM, tgm.ALARM_PROGRAM)
    case.group_lines = group_lines
    case.group_tables = tables
    case.group_pairs = [(0, 0, 1), (2, 0, 1)]
    return case


def write_memory_group(case, directory):
    case.write(directory)
    with open(os.path.join(directory, f"{case.name}.gcfg"), "w") as f:
        for entry, kind, low, size in case.group_tables:
            f.write(line("group_table", [entry, kind, low, low + size - 1, size]))
        for d, group_index, solo_index in case.group_pairs:
            f.write(line("group_pair", [d, group_index, solo_index]))
        for group_entry, single_entry in ((0, 1), (0, 2)):
            f.write(line("group_axi_pair", [group_entry, single_entry]))
        f.writelines(case.group_lines)
        f.write(line("end"))


# ============================================================================
# Main
# ============================================================================

def main():
    gen.fix_hash_seed()

    parser = gen.plant_parser("group session cases")
    parser.add_argument("--long-chain-len", type=int, default=32)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    tables = model.load_tables(None)
    gate_plant = gen.checked_plant(args, "top_gen_group")
    chain_plant = gen.ChainPlant(args.long_chain_len)

    rng = random.Random(args.seed)
    cases = make_logic_cases(gate_plant, chain_plant, tables, rng)
    for case in cases:
        case.write(args.outdir)
    write_memory_group(make_memory_case(), args.outdir)
    print(f"top_gen_group: {len(cases) + 1} cases")


if __name__ == "__main__":
    main()
