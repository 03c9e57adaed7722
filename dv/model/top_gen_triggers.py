# ============================================================================
# top_gen_triggers.py
# Trigger, timer and in-run cases for the top-level tests
# ============================================================================

import os

import numpy as np

import jlb_model as model
import top_gen as gen
from top_gen import line

# Start trigger encodings of STATUS.TRIGGER
TRIGGER = {"sw": 0, "key_on": 1, "key_off": 2, "timer": 3}

# In-run setting of the latency figure
INRUN_CHAIN_LEN = 32
INRUN_PATTERNS = 64
INRUN_SETTLE = 1
INRUN_PERIOD = 4

# Trigger offsets tried around a timer expiry, per trigger kind
COLLIDE_OFFSETS = 13


class ProgramsCase(gen.Case):
    """Several programs in one image. runs lists the programs in the order
    the test starts them, and gives the expected verdicts in that order."""

    def __init__(self, name, plant, tables):
        super().__init__(name, plant, tables)
        self.programs = []
        self.runs = []

    def program(self, trigger, sessions):
        self.programs.append((trigger, sessions))
        for s in sessions:
            self.add(s)
        return len(self.programs) - 1

    def program_line(self, index, base, trigger):
        return line("trig_program", [index, base, TRIGGER[trigger]], trigger)

    def write(self, directory, program_base=0x1000):
        image = self.image_class(base=program_base)
        bases = []
        tables_of = {}
        for index, (_, sessions) in enumerate(self.programs):
            desc_base = image.alloc(64 * len(sessions), f"descriptors {index}")
            bases.append(desc_base)
            for k, s in enumerate(sessions):
                cfg = s.cfg
                key = id(s.shared) if s.shared is not None else id(s)
                if key not in tables_of:
                    tables_of[key] = image.put_tables(s, f"{index}.{k}")
                last = k == len(sessions) - 1
                image.put_descriptor(desc_base + 64 * k,
                                     gen.desc_word0(s.domain, cfg, s.weight, last),
                                     cfg, tables_of[key])
        image.write(os.path.join(directory, f"{self.name}.mem"))

        with open(os.path.join(directory, f"{self.name}.cfg"), "w") as f:
            f.writelines(image.program_lines(bases[0]))
            for index, (trigger, _) in enumerate(self.programs):
                f.write(self.program_line(index, bases[index], trigger))
            for key, fields, label in self.settings:
                f.write(line(key, fields, label))
            ordered = [s for index, _ in self.runs for s in self.programs[index][1]]
            for key, values, label in gen.plant_lines(self.name, self.plant, ordered, directory):
                f.write(line(key, values, label))
            f.write(line("end", []))

        reported = []
        with open(os.path.join(directory, f"{self.name}.exp"), "w") as f:
            for run, (index, verdicts) in enumerate(self.runs):
                sessions = self.programs[index][1]
                for k, s in enumerate(sessions):
                    verdict = verdicts[k] if verdicts else s.verdict
                    if verdict is None:
                        continue
                    reported.append(verdict)
                    f.write(line("session", [run, s.domain, gen.VERDICT[verdict], 0,
                                             s.cfg.patterns, model.pattern_cycles(s.cfg)],
                                 verdict))
                    f.writelines(self.faillog_lines(s))
            alarm = any(v != "PASS" for v in reported)
            result = self.result or ("FAIL" if alarm else "PASS")
            alarm = alarm or result != "PASS"
            f.write(line("alarm", [int(alarm)]))
            f.write(line("result", [gen.PROG_RESULT[result]], result))
            f.write(line("end", []))


def make_trigger_cases(gate_plant, chain_plant, tables, rng):
    cases = []
    length = gate_plant.chain_len

    def gate_case(name):
        case = ProgramsCase(name, gate_plant, tables)
        case.set("plant", 0, length)
        return case

    def chain_case(name):
        case = ProgramsCase(name, chain_plant, tables)
        case.set("plant", 1, chain_plant.chain_len)
        return case

    def gate_session(domain, patterns, window=4, reseed=2):
        cfg = model.SessionCfg(patterns=patterns, chain_len=length, window=window, reseed=reseed)
        return gen.Session(domain, cfg, gen.random_seeds(rng, cfg.num_seeds, True),
                           gen.xprone_mask())

    def chain_session(domain, patterns, window=8, reseed=4):
        cfg = model.SessionCfg(patterns=patterns, chain_len=chain_plant.chain_len, divider=1,
                               settle=INRUN_SETTLE, window=window, reseed=reseed)
        return gen.Session(domain, cfg, gen.random_seeds(rng, cfg.num_seeds, True),
                           np.zeros(gen.NUM_CHAINS, dtype=np.uint8))

    # key-on program from its own base, the other bases unmapped
    case = gate_case("keyon_base")
    main = case.program("key_on", [gate_session(3, 6), gate_session(0, 4)])
    case.runs = [(main, None)]
    case.set("trig_mode", 1)
    case.set("budget", 16)
    cases.append(case)

    # key-on while a key-off program shifts on domains 1 and 2
    case = gate_case("keyon_abort")
    off = case.program("key_off", [gate_session(1, 60), gate_session(2, 60),
                                   gate_session(1, 4)])
    on = case.program("key_on", [gate_session(1, 6), gate_session(2, 5)])
    case.runs = [(off, ["ABORT", "ABORT", None]), (on, None)]
    case.result = "PASS"
    case.set("trig_mode", 2)
    case.set("budget", 16)
    case.set("abort_domains", 0b0110)
    cases.append(case)

    # timer program with one expiry while it runs
    case = chain_case("timer_overrun")
    main = case.program("timer", [chain_session(2, 80)])
    case.runs = [(main, None)]
    case.set("trig_mode", 3)
    case.set("timer_period", 2)
    cases.append(case)

    # software start while a key-off program runs
    case = gate_case("sw_refused")
    main = case.program("key_off", [gate_session(2, 40)])
    case.program("sw", [gate_session(0, 4)])
    case.runs = [(main, None)]
    case.set("trig_mode", 4)
    cases.append(case)

    # disabled triggers start nothing, then an enabled key-off does
    case = gate_case("trig_disabled")
    for trigger, domain in (("key_on", 0), ("sw", 2), ("timer", 3)):
        case.program(trigger, [gate_session(domain, 4)])
    main = case.program("key_off", [gate_session(1, 6)])
    case.runs = [(main, None)]
    case.set("trig_mode", 5)
    case.set("timer_period", 1)
    cases.append(case)

    # Key-off and software starts swept across timer expiries. The three
    # programs share one session, so every round reports the same PASS.
    case = gate_case("trig_collide")
    cfg = model.SessionCfg(patterns=4, chain_len=length, window=2, reseed=2)
    seeds = gen.random_seeds(rng, cfg.num_seeds, True)
    shared = object()
    for trigger in ("timer", "key_off", "sw"):
        index = case.program(trigger, [gen.Session(1, cfg, seeds, gen.xprone_mask(),
                                                   shared=shared)])
    case.runs = [(index, None)] * (2 * COLLIDE_OFFSETS)
    case.set("trig_mode", 8)
    case.set("timer_period", 1)
    case.set("collide", COLLIDE_OFFSETS)
    cases.append(case)

    # periodic in-run test of each domain, two timer periods per domain
    case = chain_case("inrun_periodic")
    for d in range(gen.NUM_DOMAINS):
        index = case.program("timer", [chain_session(d, INRUN_PATTERNS)])
        case.runs += [(index, None), (index, None)]
    case.set("trig_mode", 6)
    case.set("timer_period", INRUN_PERIOD)
    case.set("settle", INRUN_SETTLE)
    case.set("axi_fixed", 8)
    case.set("stall_check", 1)
    cases.append(case)

    # unlock attempts over JTAG while a timer program shifts domain 1
    case = chain_case("inrun_unlock")
    main = case.program("timer", [chain_session(1, 320, window=16, reseed=8)])
    case.runs = [(main, None)]
    case.set("trig_mode", 7)
    case.set("unlock_table", 1)
    case.set("timer_period", 1)
    case.set("watchdog", 1_000_000)
    cases.append(case)

    for case in cases:
        for s in case.sessions:
            if s.goldens is None:
                case.evaluate(s)
        print(f"top_gen: {case.name}: {len(case.programs)} programs, "
              f"{len(case.sessions)} sessions", flush=True)
    return cases
