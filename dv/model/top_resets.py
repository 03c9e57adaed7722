# ============================================================================
# top_resets.py
# Top-level cases for resets and scheduler clean-up
# ============================================================================

import jlb_model as model

# Resets alone, in the order of the testbench's case kinds
RESET_KINDS = (("por", 1, 0), ("rst", 2, 1), ("trst", 3, 2), ("pwr", 4, 3))
RESET_PATTERN = 12
RESET_CYCLES = 400

DRAIN_BURSTS = 4
DRAIN_PAUSE = 5000
DRAIN_DELAY = 200
DRAIN_PULSE = 20

HOLD_CYCLES = 3000

HANDSHAKE_WAIT = 2
HANDSHAKE_PULSE = 20
HANDSHAKE_ARREADY = 30
# rst_n pulse during an unlock, 5 clk cycles (11 ns), under two TCK periods
UNLOCK_PULSE = 5


def make_reset_cases(gate_plant, tables, rng):
    # top_gen imports this module, so it is loaded here and not at the top
    import top_gen as gen

    cases = []
    length = gate_plant.chain_len

    def gate_case(name):
        case = gen.Case(name, gate_plant, tables)
        case.set("plant", 0, length)
        case.set("trigger", 1)
        return case

    def session(case, domain, patterns, window, reseed):
        cfg = model.SessionCfg(patterns=patterns, chain_len=length, window=window, reseed=reseed)
        return case.add(gen.Session(domain, cfg, gen.random_seeds(rng, cfg.num_seeds, True),
                                    gen.xprone_mask()))

    # one reset alone in mid-shift of all four domains and of a JTAG scan
    for name, kind, domain in RESET_KINDS:
        case = gate_case(f"reset_{name}")
        for d in range(gen.NUM_DOMAINS):
            session(case, d, 96, 16, 8)
        case.set("budget", 16)
        case.set("reset_alone", kind, domain, RESET_PATTERN, RESET_CYCLES)
        case.set("unlock_table", 1)
        case.set("watchdog", 200_000)
        cases.append(case)

    # rst_n during a pause inside a burst, with four bursts outstanding
    case = gate_case("reset_drain")
    for d in range(gen.NUM_DOMAINS):
        session(case, d, 24, 8, 2)
    case.set("budget", 16)
    case.set("latency", 20, 40)
    case.set("drain_pause", DRAIN_BURSTS, DRAIN_PAUSE, DRAIN_DELAY, DRAIN_PULSE)
    case.set("watchdog", 40_000)
    cases.append(case)

    # tester session aborted by a relock while no program runs
    for name, how in (("trst", 0), ("wrong", 1)):
        case = gate_case(f"relock_{name}")
        session(case, 0, 6, 2, 2)
        case.set("relock_idle", how)
        case.set("unlock_table", 1)
        case.set("watchdog", 200_000)
        cases.append(case)

    # Early end of a session on domain 1 with its second seed burst held back
    # until the next session on the domain could have been admitted
    case = gate_case("early_slverr")
    session(case, 1, 16, 4, 2).verdict = "ERROR"
    session(case, 1, 16, 4, 2)
    case.set("latency", 100, 150)
    case.set("slverr_entries", 0, 0, 1)
    case.set("early_end", 1, 0, 4, HOLD_CYCLES)
    cases.append(case)

    case = gate_case("early_link")
    session(case, 1, 16, 4, 2).verdict = "ERROR"
    session(case, 1, 16, 4, 2)
    case.set("latency", 20, 60)
    case.set("attempt_limit", 1)
    case.set("inject", 1, 1, 2)
    case.set("link_errors", 1 << 8)
    case.set("early_end", 1, 0, 4, HOLD_CYCLES)
    cases.append(case)

    # rst_n in the cycle of an address handshake with the next read selected
    case = gate_case("rst_handshake")
    for d in range(gen.NUM_DOMAINS):
        session(case, d, 24, 4, 2)
    case.set("budget", 16)
    case.set("latency", 20, 40)
    case.set("rst_handshake", HANDSHAKE_WAIT, HANDSHAKE_PULSE, HANDSHAKE_ARREADY)
    case.set("watchdog", 40_000)
    # short rst_n pulses around a RESPONSE, then a program
    case = gate_case("unlock_pulse")
    session(case, 0, 6, 2, 2)
    case.set("unlock_pulse", UNLOCK_PULSE)
    case.set("watchdog", 400_000)
    cases.append(case)

    for case in cases:
        for item in case.sessions:
            if item.goldens is None:
                case.evaluate(item)
        print(f"top_gen: {case.name}: {len(case.sessions)} sessions", flush=True)
    return cases
