#!/usr/bin/env python3
# ============================================================================
# top_gen_los_dir.py
# Directed launch-on-shift cases for the top-level bench
# ============================================================================

import dataclasses
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_model as model  # noqa: E402

# top_gen and top_diag import each other, which works only from top_diag's side
import top_diag  # noqa: E402
import top_gen as gen  # noqa: E402
from top_gen import line  # noqa: E402
import top_gen_group as tgg  # noqa: E402
import top_gen_mem as tgm  # noqa: E402
import top_gen_triggers as tgt  # noqa: E402
from top_resets import RESET_CYCLES, RESET_KINDS, RESET_PATTERN  # noqa: E402

NUM_DOMAINS = 4

# Case kinds of tb_top_los.svh
LOS_ABORT_LAUNCH, LOS_ABORT_CAPTURE, LOS_SKIPS = 1, 2, 3

# Launch mode bit of descriptor word 0
DESC_LAUNCH_BIT = 46

# Slow scan enable of the skip device (ScanEnOneCycle = 4'b1011)
SCAN_EN_ONE_CYCLE = 0b1011
SLOW_DOMAIN = 2

# Link figures of the LOS budget, in tenths of a percent, by settle
LINK_FIGURES = {0: (848, 727), 2: (800, 686)}
LINK_LIMIT = 85

# Isolations per domain that a case may run, each checked as LOS
RERUNS = 3

CASE_NAMES = ("los_group", "los_inrun", "los_abort_launch", "los_abort_capture",
              "los_late_seed", "los_after_loc", "los_skips", "los_stall_s0", "los_stall_s2",
              "los_rst_por", "los_rst_rst", "los_rst_trst", "los_pwr")


def model_has_los():
    fields = {f.name for f in dataclasses.fields(model.SessionCfg)}
    return "launch_shift" in fields


def los_cfg(**kwargs):
    return model.SessionCfg(launch_shift=True, **kwargs)


# ============================================================================
# Cases with LOS shape lines
# ============================================================================

class LosLines:
    """LOS shape lines of the bench, added to the case's settings."""

    def los_lines(self):
        """Shape of every LOS session by domain and isolation count."""
        out = []
        count = [0] * NUM_DOMAINS
        for s in self.run_order():
            if getattr(s, "skipped", False):
                continue
            for d in getattr(s, "members", [s.domain]):
                if s.cfg.launch_shift:
                    cfg = s.cfg
                    out.append(line("los_session", [d, count[d], cfg.chain_len, cfg.divider,
                                                    cfg.settle, cfg.patterns]))
                count[d] += 1
        return out

    def run_order(self):
        return self.sessions

    def append_settings(self, directory):
        gen.insert_lines(os.path.join(directory, f"{self.name}.cfg"), self.los_lines())


class LosCase(LosLines, gen.Case):
    def write(self, directory, program_base=0x1000):
        super().write(directory, program_base)
        self.append_settings(directory)


class LosRerunCase(LosCase):
    """One program started again after each reset, so every isolation of a
    domain runs its one session."""

    def los_lines(self):
        out = []
        for s in self.sessions:
            for index in range(RERUNS):
                out.append(line("los_session", [s.domain, index, s.cfg.chain_len,
                                                s.cfg.divider, s.cfg.settle, s.cfg.patterns]))
        return out


class LosPrograms(LosLines, tgt.ProgramsCase):
    def run_order(self):
        return [s for index, _ in self.runs for s in self.programs[index][1]]

    def write(self, directory, program_base=0x1000):
        super().write(directory, program_base)
        self.append_settings(directory)


class LosGroupCase(LosLines, tgg.GroupCase):
    def run_order(self):
        order = []
        for kind, entry in self.entries:
            if kind == "group":
                order.append(_Members(entry))
            else:
                order.append(entry)
        return order

    def write(self, directory, program_base=0x1000):
        super().write(directory, program_base)
        self.append_settings(directory)


class _Members:
    def __init__(self, group):
        self.cfg = group.cfg
        self.members = tgg.members_of(group.members)
        self.domain = self.members[0]


class LosSkipCase(LosCase):
    """Program of single descriptors and skipped group descriptors. A skipped
    group is one entry with the member mask and an ERROR for every member, in
    member order, and no tables are read for it."""

    def group_skip(self, members, cfg, seeds, static_mask):
        session = gen.Session(tgg.members_of(members)[0], cfg, seeds, static_mask)
        session.members = tgg.members_of(members)
        session.mask = members
        session.skipped = True
        session.verdict = "ERROR"
        session.goldens = []
        return self.add(session)

    def memory_skip(self, domain, cfg):
        """MEMORY descriptor with the launch bit set, never read past word 0."""
        session = gen.Session(domain, cfg, [], np.zeros(gen.NUM_CHAINS, dtype=np.uint8))
        session.memory = True
        session.skipped = True
        session.verdict = "ERROR"
        session.goldens = []
        return self.add(session)

    def write(self, directory, program_base=0x1000):
        image = gen.Image(base=program_base)
        count = len(self.sessions)
        desc_base = image.alloc(64 * count, "descriptors")
        for k, s in enumerate(self.sessions):
            table_addrs = image.put_tables(s, k)
            d = desc_base + 64 * k
            if getattr(s, "memory", False):
                setup_addr = image.alloc(64, f"setup {k}")
                image.put64(d, tgm.mem_desc_word0(s.domain, s.weight, 1, 1, k == count - 1)
                            | 1 << DESC_LAUNCH_BIT)
                for w in range(1, 8):
                    image.put64(d + 8 * w, setup_addr if w == 2 else 0)
                continue
            word0 = gen.desc_word0(s.domain, s.cfg, s.weight, k == count - 1)
            if getattr(s, "mask", 0):
                word0 |= (s.mask & 0xF) << 56
            image.put_descriptor(d, word0, s.cfg, table_addrs)
        image.write(os.path.join(directory, f"{self.name}.mem"))

        with open(os.path.join(directory, f"{self.name}.cfg"), "w") as f:
            f.writelines(image.program_lines(desc_base))
            for key, fields, label in self.settings:
                f.write(line(key, fields, label))
            f.writelines(self.los_lines())
            f.write(line("end"))

        with open(os.path.join(directory, f"{self.name}.exp"), "w") as f:
            for k, s in enumerate(self.sessions):
                for d in getattr(s, "members", [s.domain]):
                    f.write(line("session", [k, d, gen.VERDICT[s.verdict], s.detected,
                                             s.cfg.patterns, model.pattern_cycles(s.cfg)],
                                 s.verdict))
            f.write(line("alarm", [1]))
            f.write(line("result", [gen.PROG_RESULT["FAIL"]], "FAIL"))
            f.write(line("end"))


# ============================================================================
# Cases
# ============================================================================

def make_cases(gate_plant, chain_plant, tables, rng):
    cases = []
    length = gate_plant.chain_len
    long_length = chain_plant.chain_len

    def gate_case(name, kind=LosCase):
        case = kind(name, gate_plant, tables)
        case.set("plant", 0, length)
        case.set("trigger", 1)
        return case

    def chain_case(name, kind=LosCase):
        case = kind(name, chain_plant, tables)
        case.set("plant", 1, long_length)
        case.set("trigger", 1)
        return case

    def seeds_of(cfg, mask_seed=True):
        return gen.random_seeds(rng, cfg.num_seeds, mask_seed)

    # Group of three in LOS with a stuck-at fault in member 1, diagnosis
    # windows, then the descriptor alone on that member
    case = LosGroupCase("los_group", gate_plant, tables)
    case.set("plant", 0, length)
    case.set("trigger", 1)
    case.set("budget", 16)
    cfg = los_cfg(patterns=8, chain_len=length, settle=1, window=1, reseed=2,
                  window_reset=True)
    seeds = seeds_of(cfg, False)
    fault = tgg.failing_fault(case.plant, case.tables, cfg, seeds, gen.xprone_mask(), rng)
    group = case.group(tgg.Group(0b1011, cfg, seeds, gen.xprone_mask(), faults={1: fault}))
    case.alone(group, 1)
    cases.append(case)

    # Periodic in-run test of each domain in LOS on the timer
    case = LosPrograms("los_inrun", chain_plant, tables)
    case.set("plant", 1, long_length)
    for d in range(NUM_DOMAINS):
        cfg = los_cfg(patterns=tgt.INRUN_PATTERNS, chain_len=long_length, divider=1,
                      settle=tgt.INRUN_SETTLE, window=8, reseed=4)
        session = gen.Session(d, cfg, seeds_of(cfg), np.zeros(gen.NUM_CHAINS, dtype=np.uint8))
        index = case.program("timer", [session])
        case.runs += [(index, None), (index, None)]
    case.set("trig_mode", 6)
    case.set("timer_period", tgt.INRUN_PERIOD)
    case.set("settle", tgt.INRUN_SETTLE)
    case.set("axi_fixed", 8)
    case.set("stall_check", 1)
    case.set("los_stall_check", 1)
    cases.append(case)

    # Abort seen in the launch or the capture cycle, after a calibration
    # abort, then the same program to its end
    for name, kind in (("los_abort_launch", LOS_ABORT_LAUNCH),
                       ("los_abort_capture", LOS_ABORT_CAPTURE)):
        case = LosPrograms(name, chain_plant, tables)
        case.set("plant", 1, long_length)
        cfg = los_cfg(patterns=12, chain_len=long_length, divider=1, settle=1, window=4,
                      reseed=4)
        session = gen.Session(1, cfg, seeds_of(cfg), np.zeros(gen.NUM_CHAINS, dtype=np.uint8))
        index = case.program("key_off", [session])
        case.runs = [(index, ["ABORT"]), (index, ["ABORT"]), (index, None)]
        case.result = "PASS"
        case.set("los_case", kind, 1, 5)
        cases.append(case)

    # Seed table read held, so that patterns of domain 2 wait for seeds
    case = gate_case("los_late_seed")
    cfg = los_cfg(patterns=24, chain_len=length, settle=2, window=4, reseed=1)
    case.add(gen.Session(2, cfg, seeds_of(cfg), gen.xprone_mask()))
    case.set("los_hold", 0, 8, 1500)
    case.set("los_wait", 2)
    cases.append(case)

    # LOC and LOS in turn on one domain, dividers 1 to 3, with a stuck-at
    # fault in one session of each mode
    case = gate_case("los_after_loc")
    shapes = ((False, 1, 1, False), (True, 0, 1, False), (False, 0, 2, False),
              (True, 2, 3, False), (True, 1, 2, True), (False, 1, 1, True), (True, 0, 1, False))
    for launch_shift, settle, divider, faulty in shapes:
        cfg = model.SessionCfg(patterns=8, chain_len=length, divider=divider, settle=settle,
                               window=1 if faulty else 4, reseed=2, window_reset=faulty,
                               launch_shift=launch_shift)
        seeds = seeds_of(cfg, not faulty)
        fault = None
        if faulty:
            fault = tgg.failing_fault(case.plant, case.tables, cfg, seeds, gen.xprone_mask(), rng)
        case.add(gen.Session(0, cfg, seeds, gen.xprone_mask(), fault=fault))
    cases.append(case)

    # Launch rule on domain 2 of a device whose scan enable there needs more
    # than one cycle: skips with ERROR, each followed by a descriptor that runs
    case = gate_case("los_skips", LosSkipCase)
    case.set("budget", 16)

    def skip_session(domain, launch_shift, settle):
        cfg = model.SessionCfg(patterns=6, chain_len=length, settle=settle, window=2, reseed=2,
                               launch_shift=launch_shift)
        return case.add(gen.Session(domain, cfg, seeds_of(cfg), gen.xprone_mask()))

    # A skip is reported at the head at once, so no skip follows a session
    # that runs on one of its domains, and the events of a domain keep
    # program order
    case.memory_skip(0, model.SessionCfg(patterns=1, chain_len=length))
    skip_session(SLOW_DOMAIN, True, 1).verdict = "ERROR"
    skip_session(0, False, 1)
    skip_session(SLOW_DOMAIN, False, 0).verdict = "ERROR"
    skip_session(3, True, 0)
    cfg = los_cfg(patterns=6, chain_len=length, settle=1, window=2, reseed=2)
    case.group_skip(0b0110, cfg, seeds_of(cfg), gen.xprone_mask())
    skip_session(SLOW_DOMAIN, False, 1)
    skip_session(1, False, 2)
    for s in case.sessions:
        if s.verdict == "ERROR" and not getattr(s, "skipped", False):
            s.skipped = True
            s.goldens = []
    case.set("los_registers", 4, SCAN_EN_ONE_CYCLE)
    case.set("unlock_table", 1)
    case.set("los_case", LOS_SKIPS, SLOW_DOMAIN, 4, length)
    case.set("watchdog", 1_000_000)
    cases.append(case)

    # Four domains reseeding every pattern at L = 32, D = 1, R = 1
    for settle in (0, 2):
        case = chain_case(f"los_stall_s{settle}")
        for d in range(NUM_DOMAINS):
            cfg = los_cfg(patterns=48, chain_len=long_length, divider=1, settle=settle, window=1,
                          reseed=1, window_reset=True)
            case.add(gen.Session(d, cfg, seeds_of(cfg),
                                 np.zeros(gen.NUM_CHAINS, dtype=np.uint8)))
        case.set("budget", 16)
        case.set("stall_check", 1)
        case.set("los_stall_check", 1)
        case.set("link_load", LINK_LIMIT)
        case.set("los_link_figures", *LINK_FIGURES[settle])
        cases.append(case)

    # Each reset alone in mid-shift of four LOS sessions and a JTAG scan
    for (name, kind, domain), case_name in zip(RESET_KINDS, ("los_rst_por", "los_rst_rst",
                                                             "los_rst_trst", "los_pwr")):
        case = gate_case(case_name, LosRerunCase)
        for d in range(NUM_DOMAINS):
            cfg = los_cfg(patterns=96, chain_len=length, settle=d % 3, window=16, reseed=8)
            case.add(gen.Session(d, cfg, seeds_of(cfg), gen.xprone_mask()))
        case.set("budget", 16)
        case.set("reset_alone", kind, domain, RESET_PATTERN, RESET_CYCLES)
        case.set("unlock_table", 1)
        case.set("watchdog", 200_000)
        cases.append(case)

    for case in cases:
        if isinstance(case, LosGroupCase):
            case.evaluate_all()
        for s in case.sessions:
            if s.goldens is None:
                case.evaluate(s)
        print(f"top_gen_los_dir: {case.name}: {len(case.sessions)} sessions", flush=True)
    return cases


def write_unavailable(directory, reason):
    """A case the model cannot give makes its test fail with the reason."""
    for name in CASE_NAMES:
        with open(os.path.join(directory, f"{name}.cfg"), "w") as f:
            f.write(line("los_unavailable", [], reason))
            f.write(line("end"))
        with open(os.path.join(directory, f"{name}.exp"), "w") as f:
            f.write(line("end"))
        with open(os.path.join(directory, f"{name}.mem"), "w") as f:
            f.write("@0\n0000000000000000\n")


def main():
    gen.fix_hash_seed()

    parser = gen.plant_parser("directed launch-on-shift cases")
    parser.add_argument("--long-chain-len", type=int, default=32)
    parser.add_argument("--tables", default=None)
    parser.add_argument("--seed", type=int, default=12)
    args = parser.parse_args()

    if not model_has_los():
        print("top_gen_los_dir: the reference model has no launch-on-shift sessions; "
              "every LOS case is written to fail", file=sys.stderr)
        write_unavailable(args.outdir, "reference_model_without_LOS")
        return
    rng = random.Random(args.seed)
    tables = model.load_tables(args.tables)
    gate_plant = gen.GatePlant(args.netlist, args.chain_len)
    chain_plant = gen.ChainPlant(args.long_chain_len)
    cases = make_cases(gate_plant, chain_plant, tables, rng)
    top_diag.write_cases(cases, args.outdir, random.Random(args.seed + 1))


if __name__ == "__main__":
    main()
