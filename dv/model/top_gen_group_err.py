#!/usr/bin/env python3
# ============================================================================
# top_gen_group_err.py
# Group session error, reset and review cases
# ============================================================================

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_model as model  # noqa: E402

# top_gen and top_diag import each other, which works only from top_diag's side
import top_diag  # noqa: E402,F401
import top_gen as gen  # noqa: E402
from top_gen import line  # noqa: E402

NUM_DOMAINS = 4
CHAIN_LEN = 8
SETTLE = 1

# Case kinds of tb_top_group_err.svh
RUN, ATTEMPT, POWER, RESET, ABORT, STALE_ACK, ABORT_START = range(1, 8)
RESET_POR, RESET_RST, RESET_TRST = 1, 2, 3
ABORT_PIN, ABORT_SW = 0, 1
START_SENT, START_RESENT = 0, 1

# Link numbers of the testbench: link n runs into node n, link 4 into the host
HOST_LINK = 4
TRAILER = 0xFF

OP_GWRITE = 0x4
OP_GSYNC = 0x5
OP_STATUS = 0x8
OP_NACK = 0x9

EP_CFG0 = 0x001
EP_MASK0 = 0x010
EP_SEED_LO = 0x020
EP_CTRL = 0x030
EP_GO = 0x036


# ============================================================================
# Cases with group descriptors and several programs
# ============================================================================

def mask_of(members):
    return sum(1 << d for d in members)


class GroupCase(gen.Case):
    """Programs of single and group descriptors, one image, run one after the
    other by the testbench. Every member's verdict is listed per program."""

    def __init__(self, name, plant, tables, rng):
        super().__init__(name, plant, tables)
        self.rng = rng
        self.programs = [[]]
        self.results = []
        self.set("plant", 1, CHAIN_LEN)
        self.set("trigger", 1)

    def next_program(self):
        self.programs.append([])

    def entry(self, members, patterns, window, reseed, weight=1, masked=0, same_as=None):
        if same_as is not None:
            # Same descriptor tables as an earlier entry, read from one place
            if same_as.shared is None:
                same_as.shared = object()
            cfg, seeds, static_mask = same_as.cfg, same_as.seeds, same_as.static_mask
        else:
            cfg = model.SessionCfg(patterns=patterns, chain_len=CHAIN_LEN, settle=SETTLE,
                                   window=window, reseed=reseed)
            static_mask = gen.xprone_mask()
            for chain in self.rng.sample(range(gen.NUM_CHAINS), masked):
                static_mask[chain] = 1
            seeds = gen.random_seeds(self.rng, cfg.num_seeds, True)
        item = gen.Session(members[0], cfg, seeds, static_mask, weight=weight,
                           shared=same_as.shared if same_as is not None else None)
        item.members = list(members)
        item.verdicts = {d: "PASS" for d in members}
        item.reported = {d: True for d in members}
        item.grouped = len(members) > 1
        self.programs[-1].append(item)
        self.sessions.append(item)
        return item

    def group(self, members, patterns, window, reseed, **kwargs):
        return self.entry(members, patterns, window, reseed, **kwargs)

    def single(self, domain, patterns, window, reseed, **kwargs):
        return self.entry([domain], patterns, window, reseed, **kwargs)

    def corrupt(self, link, op, select, occurrence, word, bit, program=0):
        """Bit flip of one word on the link into a node or the host. A request
        is chosen by op and address among the host's first sends of the
        program, a response by op and source node on the return link."""
        self.set("group_corrupt", link, op, select, occurrence | program << 8, word, bit)

    def evaluate_all(self):
        for item in self.sessions:
            if item.goldens is None:
                self.evaluate(item)
            for d in item.members:
                if item.verdicts[d] == "PASS" and item.verdict != "PASS":
                    item.verdicts[d] = item.verdict

    def program_result(self, program):
        if self.results and len(self.results) > program and self.results[program]:
            return self.results[program]
        verdicts = [item.verdicts[d] for item in self.programs[program] for d in item.members
                    if item.reported[d]]
        return "PASS" if all(v == "PASS" for v in verdicts) else "FAIL"

    def write(self, directory, program_base=0x1000):
        image = gen.Image(base=program_base)
        bases = [image.alloc(64 * len(program), f"descriptors {p}")
                 for p, program in enumerate(self.programs)]
        tables_of = {}
        for k, item in enumerate(self.sessions):
            key = id(item.shared) if item.shared is not None else id(item)
            if key not in tables_of:
                tables_of[key] = image.put_tables(item, k)

        # Byte 7 bits 3:0 of a group descriptor hold the member mask
        for p, program in enumerate(self.programs):
            for k, item in enumerate(program):
                key = id(item.shared) if item.shared is not None else id(item)
                word0 = gen.desc_word0(item.members[0], item.cfg, item.weight,
                                       k == len(program) - 1)
                if item.grouped:
                    word0 |= mask_of(item.members) << 56
                image.put_descriptor(bases[p] + 64 * k, word0, item.cfg, tables_of[key])
        image.write(os.path.join(directory, f"{self.name}.mem"))

        with open(os.path.join(directory, f"{self.name}.cfg"), "w") as f:
            f.writelines(image.program_lines(bases[0]))
            for key, fields, label in self.settings:
                f.write(line(key, fields, label))
            for p, program in enumerate(self.programs):
                result = self.program_result(p)
                f.write(line("group_program", [p, bases[p], gen.PROG_RESULT[result]], result))
                for item in program:
                    for d in item.members:
                        if item.reported[d]:
                            verdict = item.verdicts[d]
                            f.write(line("group_verdict", [p, d, gen.VERDICT[verdict]], verdict))
            f.write(line("end", []))

        # Every session once, for the end-of-test checks of the testbench
        with open(os.path.join(directory, f"{self.name}.exp"), "w") as f:
            for k, item in enumerate(self.sessions):
                for d in item.members:
                    if not item.reported[d]:
                        continue
                    verdict = item.verdicts[d]
                    f.write(line("session", [k, d, gen.VERDICT[verdict], 0, item.cfg.patterns,
                                             model.pattern_cycles(item.cfg)], verdict))
            result = self.program_result(len(self.programs) - 1)
            f.write(line("alarm", [int(result != "PASS")]))
            f.write(line("result", [gen.PROG_RESULT[result]], result))
            f.write(line("end", []))


# ============================================================================
# Cases
# ============================================================================

def make_cases(seed):
    rng = random.Random(seed)
    tables = model.load_tables(None)
    plant = gen.ChainPlant(CHAIN_LEN)
    cases = []

    def new(name):
        case = GroupCase(name, plant, tables, rng)
        cases.append(case)
        return case

    full = [0, 1, 2, 3]

    # CRC errors on seed refills at each member, then on the configuration
    # and mask of a second session
    case = new("group_error_crc_gwrite")
    case.set("group_error", RUN)
    case.group(full, 24, 4, 1)
    case.group(full, 8, 2, 2, masked=6)
    for occurrence, node in ((3, 0), (7, 1), (11, 2), (15, 3)):
        case.corrupt(node, OP_GWRITE, EP_SEED_LO, occurrence, 1, 7)
    case.corrupt(1, OP_GWRITE, EP_MASK0, 2, 9, 3)
    case.corrupt(3, OP_GWRITE, EP_CFG0, 2, 1, 4)

    # GSYNC corrupted at each member, masks alternating so that every
    # session starts with a GSYNC
    case = new("group_error_crc_gsync")
    case.set("group_error", RUN)
    for members in ([0, 1], [2, 3], [0, 1], [2, 3]):
        case.group(members, 6, 2, 2)
    for occurrence, node in ((1, 0), (2, 2), (3, 1), (4, 3)):
        case.corrupt(node, OP_GSYNC, 0, occurrence, TRAILER, 0)

    # GO corrupted at each member, one session each
    case = new("group_error_crc_go")
    case.set("group_error", RUN)
    for node in range(NUM_DOMAINS):
        case.group(full, 6, 2, 2)
        case.corrupt(node, OP_GWRITE, EP_GO, node + 1, 1, 0)

    # STATUS of each member corrupted in front of the host
    case = new("group_error_crc_status")
    case.set("group_error", RUN)
    case.group(full, 16, 4, 1)
    for node in range(NUM_DOMAINS):
        case.corrupt(HOST_LINK, OP_STATUS, node, 2 + node, 1, 1)

    # A refill NACKed by members 2 and 3, both NACKs corrupted, so only the
    # response timeout resends it. Then one at node 0 with the NACK of
    # member 0 corrupted and those of 1 to 3 delivered.
    case = new("group_error_crc_nack")
    case.set("group_error", RUN)
    case.set("resp_timeout", 0x100)
    case.group(full, 24, 4, 1)
    case.corrupt(2, OP_GWRITE, EP_SEED_LO, 3, 1, 5)
    case.corrupt(HOST_LINK, OP_NACK, 2, 1, TRAILER, 3)
    case.corrupt(HOST_LINK, OP_NACK, 3, 1, TRAILER, 3)
    case.corrupt(0, OP_GWRITE, EP_SEED_LO, 12, 1, 5)
    case.corrupt(HOST_LINK, OP_NACK, 0, 1, TRAILER, 3)

    # Every STATUS of member 1 lost for 400 cycles from the START
    case = new("group_error_status_lost")
    case.set("group_error", RUN)
    case.set("resp_timeout", 0x100)
    case.set("group_drop", 1, 400)
    case.group(full, 16, 4, 1)

    # One attempt and a CRC error on a refill: group link error, every member
    # ERROR, then a group session with a new GSYNC and a single one pass
    case = new("group_error_attempt_limit")
    case.set("group_error", ATTEMPT, 0, 4, mask_of([0, 1, 2]))
    case.set("attempt_limit", 1)
    failed = case.group([0, 1, 2], 16, 4, 1)
    failed.verdicts = {d: "ERROR" for d in failed.members}
    case.group([0, 1, 2], 8, 2, 1)
    case.single(3, 6, 2, 2)

    # Power loss of member 1 mid-shift. The long session on domain 3 keeps the
    # next descriptor at the head until the power has returned.
    case = new("group_error_power_loss")
    case.set("group_error", POWER, 1, 4, 120)
    lost = case.group([0, 1, 2], 30, 4, 1)
    lost.verdicts = {d: "ERROR" for d in lost.members}
    case.single(3, 200, 50, 10)
    case.single(3, 6, 2, 2)
    case.group([0, 1, 2], 8, 2, 1)

    # Each reset alone in mid-session of a group of three, then a new program
    for name, kind in (("por", RESET_POR), ("rst", RESET_RST), ("trst", RESET_TRST)):
        case = new(f"group_error_reset_{name}")
        case.set("group_error", RESET, kind, 2, 6, 200)
        cut = case.group([1, 2, 3], 40, 8, 1)
        if kind != RESET_TRST:
            cut.reported = {d: False for d in cut.members}
        case.next_program()
        case.group([1, 2, 3], 8, 2, 2)
        case.single(0, 6, 2, 2)

    # abort_req mid-shift of a group of four, then the next program
    case = new("group_error_abort")
    case.set("group_error", ABORT, ABORT_PIN, 2, 6)
    aborted = case.group(full, 40, 8, 1)
    aborted.verdicts = {d: "ABORT" for d in full}
    case.results = ["ABORTED"]
    case.next_program()
    case.group(full, 6, 2, 2)

    # BR-1: group {2,3}, then {0,1} until the held acknowledgement of 2 and 3
    # lies 2 to 4 ahead of the next GSYNC, then {2,3} again with new setup and
    # that GSYNC corrupted at member 3. Programs 1 and 2 differ in length, so
    # the testbench can move the group sequence by different steps.
    case = new("group_br1_stale_ack")
    case.set("group_error", STALE_ACK, 3)
    case.group([2, 3], 6, 3, 2)
    case.next_program()
    case.group([0, 1], 5, 5, 1)
    case.next_program()
    case.group([0, 1], 6, 6, 1)
    case.next_program()
    case.group([2, 3], 8, 4, 2, masked=40)
    case.corrupt(3, OP_GSYNC, 0, 1, TRAILER, 0, program=3)

    # BR-2: abort_req in the cycle after the group START is sent, and during
    # its resend after member 2 answered it with NACK
    for name, when in (("start", START_SENT), ("resend", START_RESENT)):
        case = new(f"group_br2_abort_{name}")
        case.set("group_error", ABORT_START, when)
        aborted = case.group([0, 2, 3], 12, 4, 1)
        aborted.verdicts = {d: "ABORT" for d in aborted.members}
        case.results = ["ABORTED"]
        if when == START_RESENT:
            case.corrupt(2, OP_GWRITE, EP_CTRL, 1, 1, 12)
        case.next_program()
        case.group([0, 2, 3], 6, 2, 2)

    # BR-3: isolation timeout of member 1 in a group of three. The other two
    # pass, as does the same descriptor run alone on each afterwards.
    case = new("group_br3_iso_timeout")
    case.set("group_error", RUN)
    case.set("hs_timeout", 4)
    case.set("iso_delay", 1, 400)
    timed_out = case.group([0, 1, 2], 12, 4, 1)
    timed_out.verdicts[1] = "ERROR"
    case.single(0, 12, 4, 1, same_as=timed_out)
    case.single(2, 12, 4, 1, same_as=timed_out)

    # G-3: the same timeout in a group of two, so the refills after it go to
    # a mask of one member
    case = new("group_g3_two_members")
    case.set("group_error", RUN)
    case.set("hs_timeout", 4)
    case.set("iso_delay", 1, 400)
    timed_out = case.group([0, 1], 12, 4, 1)
    timed_out.verdicts[1] = "ERROR"
    case.single(0, 12, 4, 1, same_as=timed_out)

    # BR-4: weight times members over BUDGET, skipped with ERROR for every
    # member, then an ordinary descriptor and a group that fits
    case = new("group_br4_over_budget")
    case.set("group_error", RUN)
    case.set("budget", 100)
    heavy = case.group([0, 1, 2], 6, 2, 2, weight=40)
    heavy.verdicts = {d: "ERROR" for d in heavy.members}
    heavy.skipped = True
    case.single(3, 6, 2, 2, weight=40)
    case.group([0, 1, 2], 6, 2, 2, weight=30)

    # BR-4: member 2 powered down as the group reaches the head, skipped as
    # NOT_RUN for every member, then an ordinary descriptor
    case = new("group_br4_powered_down")
    case.set("group_error", RUN)
    case.set("group_power_off", 2, 1500)
    down = case.group([0, 1, 2], 6, 2, 2)
    down.verdicts = {d: "NOT_RUN" for d in down.members}
    down.skipped = True
    case.single(3, 6, 2, 2)

    for case in cases:
        case.evaluate_all()
        skipped = [item for item in case.sessions if getattr(item, "skipped", False)]
        for item in skipped:
            case.set("group_skip_order", mask_of(item.members), gen.VERDICT[item.verdicts[
                item.members[0]]])
    return cases


def main():
    parser = argparse.ArgumentParser(description="group session error and review cases")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    cases = make_cases(args.seed)
    for case in cases:
        case.write(args.outdir)
    print(f"top_gen_group_err: {len(cases)} cases")


if __name__ == "__main__":
    main()
