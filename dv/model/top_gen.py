#!/usr/bin/env python3
# ============================================================================
# top_gen.py
# Test programs and expected verdicts for top-level tests
# ============================================================================

import argparse
import hashlib
import os
import random
import re
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_model as model  # noqa: E402
import top_diag  # noqa: E402
from top_resets import make_reset_cases  # noqa: E402

NUM_CHAINS = 512
NUM_DOMAINS = 4
X_PRONE_CHAINS = (30, 142, 326, 478)

NUM_FIELDS = 6

VERDICT = {"NONE": 0, "PASS": 1, "FAIL": 2, "ABORT": 3, "ERROR": 4, "NOT_RUN": 5}
PROG_RESULT = {"NONE": 0, "PASS": 1, "FAIL": 2, "ABORTED": 3, "DESC_ERROR": 4}


def line(key, values=(), label="-"):
    fields = list(values) + [0] * (NUM_FIELDS - len(values))
    return f"{key} " + " ".join(f"{int(v):x}" for v in fields) + f" {label}\n"


# ============================================================================
# Plant netlist
# ============================================================================

CELL_LIBRARY = r"""
jlb_cell_buf   input(A)     output(Y) Y=BUF1(A) ;
jlb_cell_inv   input(A)     output(Y) Y=INV1(A) ;
jlb_cell_and2  input(A,B)   output(Y) Y=AND2(A,B) ;
jlb_cell_nand2 input(A,B)   output(Y) Y=NAND2(A,B) ;
jlb_cell_or2   input(A,B)   output(Y) Y=OR2(A,B) ;
jlb_cell_nor2  input(A,B)   output(Y) Y=NOR2(A,B) ;
jlb_cell_xor2  input(A,B)   output(Y) Y=XOR2(A,B) ;
jlb_cell_xnor2 input(A,B)   output(Y) Y=XNOR2(A,B) ;
jlb_cell_mux2  input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
jlb_cell_dff   input(D,CK)  output(Q) Q=DFF(D,CK) ;
"""

# Gate table opcodes, shared with the testbench evaluator
CELL_OPCODE = {
    "jlb_cell_buf": 0,
    "jlb_cell_inv": 1,
    "jlb_cell_and2": 2,
    "jlb_cell_nand2": 3,
    "jlb_cell_or2": 4,
    "jlb_cell_nor2": 5,
    "jlb_cell_xor2": 6,
    "jlb_cell_xnor2": 7,
    "jlb_cell_mux2": 8,
}
CELL_PINS = {"jlb_cell_mux2": 3, "jlb_cell_buf": 1, "jlb_cell_inv": 1}

MAX_SIMS = 64
FRAME_CACHE = 8
SHIFT_CHECK_SEED = 12
SHIFT_CHECK_SIMS = 512

NET_CONST0 = 0
NET_CONST1 = 1


class GatePlant:
    """Synthesized plant: gate table for the testbench, kyupy for responses."""

    def __init__(self, netlist, chain_len):
        from kyupy import logic_sim, techlib, verilog

        self.chain_len = chain_len
        self.num_flops = NUM_CHAINS * chain_len
        self.library = techlib.TechLib(CELL_LIBRARY)
        self.circuit = verilog.load(netlist, tlib=self.library)
        self._build_table()

        self.sim_circuit = self.circuit.copy()
        self.sim_circuit.resolve_tlib_cells(self.library)

        # Alias nets that nothing reads stop the simulator's scheduler from
        # evaluating their drivers, so they are removed first.
        keep = set(self.sim_circuit.io_nodes)
        for fork in list(self.sim_circuit.forks.values()):
            if fork.circuit is not None:
                self.sim_circuit.remove_dangling_nodes(fork, keep=keep)
        self.fault_sites = [net for net in self.fault_sites
                            if self.net_names[net] in self.sim_circuit.forks]
        fanout = self.input_fanout()
        self.transition_sites = [net for net in self.fault_sites if net not in fanout]
        self.sim = None
        self._frame_cache = {}
        self._exposed = {}
        self._shift_sim = None
        self._shift_states = None
        self.logic_sim = logic_sim
        s_index = {n.name: i for i, n in enumerate(self.sim_circuit.s_nodes)
                   if n.kind in ("input", "output")}
        dff_index = {}
        for i, n in enumerate(self.sim_circuit.s_nodes):
            if "dff" in n.kind.lower():
                dff_index[n.name] = i
        self.s_flop = np.array([dff_index[name] for name in self.flop_cells])
        self.s_inputs = [s_index[name] for name in self.input_names]

    # ------------------------------------------------------------------
    # Net numbering and gate table
    # ------------------------------------------------------------------

    def _root(self, fork):
        while len(fork.ins) > 0 and fork.ins[0] is not None \
                and fork.ins[0].driver.kind == "__fork__":
            fork = fork.ins[0].driver
        return fork

    def _build_table(self):
        c = self.circuit
        net_of = {}
        names = ["const0", "const1"]

        def new_net(fork):
            net_of[fork.name] = len(names)
            names.append(fork.name)

        # constants
        for fork in c.forks.values():
            if len(fork.ins) and fork.ins[0] is not None:
                kind = fork.ins[0].driver.kind
                if kind == "__const0__":
                    net_of[fork.name] = NET_CONST0
                elif kind == "__const1__":
                    net_of[fork.name] = NET_CONST1

        # primary inputs
        self.input_names = ["scan_en"] \
            + [f"scan_in[{k}]" for k in range(NUM_CHAINS)] \
            + [f"random_in[{k}]" for k in range(len(X_PRONE_CHAINS) * self.chain_len)]
        for name in self.input_names:
            new_net(c.forks[name])

        # flops in chain order, found by the kept state_q name among the
        # aliases of each Q net
        flops = [n for n in c.nodes if n.kind == "jlb_cell_dff"]
        order = {}
        for n in flops:
            index = None
            pending = [n.outs[0].reader]
            seen = set()
            while pending and index is None:
                fork = pending.pop()
                if fork in seen or fork.kind != "__fork__":
                    continue
                seen.add(fork)
                match = re.fullmatch(r"state_q\[(\d+)\]", fork.name)
                if match:
                    index = int(match.group(1))
                pending += [line.reader for line in fork.outs if line is not None]
            if index is None:
                raise RuntimeError(f"flop {n.name} drives no state_q net")
            order[index] = n
        if sorted(order) != list(range(self.num_flops)):
            raise RuntimeError("flop set does not match the chain layout")
        self.flop_cells = [order[k].name for k in range(self.num_flops)]
        for k in range(self.num_flops):
            new_net(order[k].outs[0].reader)

        # gates in topological order
        gates = []
        for n in c.topological_order():
            if n.kind not in CELL_OPCODE:
                continue
            out_fork = n.outs[0].reader if n.outs[0] is not None else None
            if out_fork is None:
                continue
            new_net(out_fork)
            gates.append(n)

        def net(fork):
            fork = self._root(fork)
            if fork.name in net_of:
                return net_of[fork.name]
            kind = fork.ins[0].driver.kind if len(fork.ins) else "__const0__"
            raise RuntimeError(f"net {fork.name} driven by {kind} has no number")

        self.gate_rows = []
        for n in gates:
            pins = [net(line.driver) if line is not None else NET_CONST0
                    for line in list(n.ins)[:CELL_PINS.get(n.kind, 2)]]
            pins += [NET_CONST0] * (3 - len(pins))
            self.gate_rows.append((CELL_OPCODE[n.kind], pins[0], pins[1], pins[2],
                                   net(n.outs[0].reader)))
        self.flop_rows = [(net(order[k].ins[0].driver), net(order[k].outs[0].reader))
                          for k in range(self.num_flops)]
        self.net_names = names
        self.net_of = net_of

        # Faults are sampled on gate outputs off the chain path, and
        # sample_faults() also drops any fault that changes a shift cycle. A
        # fault that breaks the chain is left to the chain flush, and its effect
        # on the signature depends on scan-in values during capture that are
        # not fixed.
        chain_path = {net for net, _ in self.flop_rows} | {q for _, q in self.flop_rows}
        self.fault_sites = sorted({row[4] for row in self.gate_rows if row[4] not in chain_path})

    def input_fanout(self):
        """Nets in the combinational fan-out of scan_en, scan_in and random_in."""
        reached = set(range(2, 2 + len(self.input_names)))
        for _, a, b, select, y in self.gate_rows:
            if a in reached or b in reached or select in reached:
                reached.add(y)
        return reached

    def gate_hex(self):
        return [f"{op:01x}{a:05x}{b:05x}{s:05x}{y:05x}" for op, a, b, s, y in self.gate_rows]

    def check_gate_table(self, directory, program):
        """Stops the generator when the gate table already in directory is
        not this plant's, because its fault nets would not match it."""
        path = os.path.join(directory, "plant_gates.hex")
        if os.path.exists(path):
            with open(path) as f:
                if f.read().split() != self.gate_hex():
                    sys.exit(f"{program}: gate table differs from the one the testbench loads")

    def write_tables(self, directory):
        # Other generators compare the gate table while they run beside this
        # one, so each file appears whole, by a rename
        def put(name, lines):
            path = os.path.join(directory, name)
            with open(path + ".part", "w") as f:
                f.writelines(lines)
            os.replace(path + ".part", path)

        put("plant_gates.hex", (row + "\n" for row in self.gate_hex()))
        put("plant_flops.hex", (f"{d:05x}{q:05x}\n" for d, q in self.flop_rows))
        put("plant_nets.txt", (f"{k} {name}\n" for k, name in enumerate(self.net_names)))
        put("plant_size.txt", [f"{len(self.gate_rows)} {len(self.net_names)} {self.chain_len}\n"])

    # ------------------------------------------------------------------
    # kyupy simulation of the two capture cycles
    # ------------------------------------------------------------------

    def _fault_line(self, net):
        fork = self.sim_circuit.forks[self.net_names[net]]
        return fork.ins[0].index

    def disturbs_shift(self, fault, rng):
        """True when the fault changes a shift cycle for random states."""
        if self.sim is None:
            self.sim = self.logic_sim.LogicSim(self.sim_circuit, sims=MAX_SIMS, m=2)
        sim = self.sim
        nbytes = sim.s.shape[-1]
        state = np.array([[rng.getrandbits(8) for _ in range(nbytes)]
                          for _ in range(len(self.s_flop))], dtype=np.uint8)
        inputs = np.array([[rng.getrandbits(8) for _ in range(nbytes)]
                           for _ in range(len(self.s_inputs))], dtype=np.uint8)
        inputs[0, :] = 255
        results = []
        for kwargs in ({}, {"fault_line": self._fault_line(fault[0]),
                            "fault_mask": np.full(nbytes, 255, dtype=np.uint8),
                            "fault_model": int(fault[1])}):
            sim.s[...] = 0
            sim.s[0, self.s_flop, 0, :] = state
            sim.s[0, self.s_inputs, 0, :] = inputs
            sim.s_to_c()
            sim.c_prop(**kwargs)
            sim.c_to_s()
            results.append(sim.s[1, self.s_flop, 0, :].copy())
        return bool(np.any(results[0] != results[1]))

    def sample_faults(self, rng, count):
        """Stuck-at faults that leave shifting intact, so only captures differ."""
        faults = []
        for net in rng.sample(self.fault_sites, len(self.fault_sites)):
            fault = (net, rng.getrandbits(1))
            if not self.disturbs_shift(fault, rng):
                faults.append(fault)
                if len(faults) == count:
                    break
        return faults

    def shift_exposed(self, net):
        """True when flipping the net changes a shift cycle for random states.

        Synthesis merges most scan multiplexers into the functional gates, and
        some of those gates read a functional net whose value the scan path
        only masks logically. A delayed value of such a net at a shift edge
        corrupts the shift, so the net is not sampled.
        """
        if net in self._exposed:
            return self._exposed[net]
        if self._shift_sim is None:
            self._shift_sim = self.logic_sim.LogicSim(self.sim_circuit, sims=SHIFT_CHECK_SIMS, m=2)
            nbytes = self._shift_sim.s.shape[-1]
            rng = np.random.default_rng(SHIFT_CHECK_SEED)
            state = rng.integers(0, 256, size=(len(self.s_flop), nbytes), dtype=np.uint8)
            inputs = rng.integers(0, 256, size=(len(self.s_inputs), nbytes), dtype=np.uint8)
            inputs[0, :] = 255
            self._shift_states = (state, inputs, self._shift_frame(state, inputs))
        state, inputs, expect = self._shift_states
        exposed = bool(np.any(self._shift_frame(state, inputs, self._fault_line(net)) != expect))
        self._exposed[net] = exposed
        return exposed

    def _shift_frame(self, state, inputs, line=-1):
        sim = self._shift_sim
        sim.s[...] = 0
        sim.s[0, self.s_flop, 0, :] = state
        sim.s[0, self.s_inputs, 0, :] = inputs
        sim.s_to_c()
        if line >= 0:
            sim.c_prop(fault_line=line, fault_mask=np.full(sim.s.shape[-1], 255, dtype=np.uint8),
                       fault_model=2)
        else:
            sim.c_prop()
        sim.c_to_s()
        return sim.s[1, self.s_flop, 0, :].copy()

    def sample_transition_faults(self, rng, count):
        """Transition faults (net, direction), half slow-to-rise (0), half slow-to-fall (1)."""
        nets = []
        for net in rng.sample(self.transition_sites, len(self.transition_sites)):
            if not self.shift_exposed(net):
                nets.append(net)
                if len(nets) == count:
                    break
        if len(nets) < count:
            raise ValueError(f"only {len(nets)} transition sites leave shifting intact")
        directions = [0] * (count // 2) + [1] * (count - count // 2)
        rng.shuffle(directions)
        return list(zip(nets, directions))

    def capture(self, states, fault=None, launch_shift=False, random_in=None):
        """states (P, 512, L) loaded flops -> (P, 512, L) after the capture pulses.

        LOC takes the launch and the capture pulse, LOS the capture pulse only.
        random_in (P, 4L) holds the random inputs of every capture edge, zero if None.
        """
        patterns = states.shape[0]
        if patterns > MAX_SIMS:
            return np.concatenate([
                self.capture(states[k:k + MAX_SIMS], fault, launch_shift,
                             None if random_in is None else random_in[k:k + MAX_SIMS])
                for k in range(0, patterns, MAX_SIMS)])
        if self.sim is None:
            self.sim = self.logic_sim.LogicSim(self.sim_circuit, sims=MAX_SIMS, m=2)
        sim = self.sim
        nbytes = sim.s.shape[-1]
        sim.s[...] = 0
        flat = np.zeros((MAX_SIMS, self.num_flops), dtype=np.uint8)
        flat[:patterns] = states.reshape(patterns, self.num_flops)
        packed = np.packbits(flat.T, axis=1, bitorder="little")
        sim.s[0, self.s_flop, 0, :] = packed[:, :nbytes]

        # scan enable and scan-in stay at zero
        if random_in is not None:
            flat = np.zeros((MAX_SIMS, len(self.s_inputs) - 1 - NUM_CHAINS), dtype=np.uint8)
            flat[:patterns] = random_in
            packed = np.packbits(flat.T, axis=1, bitorder="little")
            sim.s[0, self.s_inputs[1 + NUM_CHAINS:], 0, :] = packed[:, :nbytes]
        kwargs = {}
        if fault is not None:
            net, value = fault
            kwargs = {"fault_line": self._fault_line(net),
                      "fault_mask": np.full(nbytes, 255, dtype=np.uint8),
                      "fault_model": int(value)}
        for _ in range(1 if launch_shift else 2):
            sim.s_to_c()
            sim.c_prop(**kwargs)
            sim.c_to_s()
            sim.s_ppo_to_ppi()
        result = np.unpackbits(sim.s[0, self.s_flop, 0, :], axis=1,
                               bitorder="little")[:, :patterns]
        return np.ascontiguousarray(result.T.reshape(patterns, NUM_CHAINS, self.chain_len))

    # ------------------------------------------------------------------
    # Transition faults
    # ------------------------------------------------------------------

    def _simulator(self):
        if self.sim is None:
            self.sim = self.logic_sim.LogicSim(self.sim_circuit, sims=MAX_SIMS, m=2)
        return self.sim

    def _frame(self, state, scan_en, scan_in=None, line=-1, delay=None):
        """One clk cycle from packed flops (num_flops, nbytes) to the next flops.

        Without a delay the values of every line are returned too. With delay
        (direction, previous driver values) the line shows the AND
        (slow-to-rise) or OR (slow-to-fall) of its driver and those values.
        """
        sim = self._simulator()
        sim.s[...] = 0
        sim.s[0, self.s_flop, 0, :] = state
        sim.s[0, self.s_inputs[0], 0, :] = 255 if scan_en else 0
        if scan_in is not None:
            sim.s[0, self.s_inputs[1:1 + NUM_CHAINS], 0, :] = scan_in
        kwargs = {}
        if delay is not None:
            direction, previous = delay
            if direction == 0:
                kwargs = {"fault_line": line, "fault_mask": ~previous, "fault_model": 0}
            else:
                kwargs = {"fault_line": line, "fault_mask": previous.copy(), "fault_model": 1}
        sim.s_to_c()
        sim.c_prop(**kwargs)
        sim.c_to_s()
        following = sim.s[1, self.s_flop, 0, :].copy()
        if delay is not None:
            return following, None
        return following, sim.c[:, 0, :].copy()

    def _driver(self, lines, line):
        return lines[self.sim.c_locs[line]]

    def _pack(self, states):
        """(n, 512, L) flops -> (num_flops, nbytes) slots."""
        nbytes = self._simulator().s.shape[-1]
        flat = np.zeros((MAX_SIMS, self.num_flops), dtype=np.uint8)
        flat[:states.shape[0]] = states.reshape(states.shape[0], self.num_flops)
        return np.packbits(flat.T, axis=1, bitorder="little")[:, :nbytes]

    def _pack_chains(self, bits):
        """(n, 512) chain bits -> (512, nbytes) slots."""
        nbytes = self._simulator().s.shape[-1]
        flat = np.zeros((MAX_SIMS, NUM_CHAINS), dtype=np.uint8)
        flat[:bits.shape[0]] = bits
        return np.packbits(flat.T, axis=1, bitorder="little")[:, :nbytes]

    def _unpack(self, packed, patterns):
        bits = np.unpackbits(packed, axis=1, bitorder="little")[:, :patterns]
        return np.ascontiguousarray(bits.T.reshape(patterns, NUM_CHAINS, self.chain_len))

    def transition_capture(self, states, tfault, cfg, init, good=None):
        """Faulty responses (P, 512, L) of a transition fault (net, direction).

        init is the plant state (512, L) before the session. Patterns run in
        order on the faulty machine, because the scan-out flop of V1 (LOS) or
        V0 (LOC with D + S of 1) holds f[0] of the previous faulty capture.
        The patterns of a block are simulated side by side and the f[0] bits
        they assume are iterated until they equal the captures, which gives
        the in-order result.
        """
        net, direction = tfault
        line = self._fault_line(net)
        states = np.asarray(states, dtype=np.uint8)
        patterns = states.shape[0]
        previous = np.asarray(init, dtype=np.uint8)[:, 0]
        if good is None:
            good = self.capture(states, launch_shift=cfg.launch_shift)
        shifted = launch_from_shift(cfg)
        result = []
        for start in range(0, patterns, MAX_SIMS):
            block = states[start:start + MAX_SIMS]
            count = block.shape[0]
            assumed = good[start:start + count, :, 0].copy()
            for _ in range(count + 1):
                scan_out = np.concatenate([previous[None, :], assumed[:-1]])
                frames = self._free_frames(block, scan_out, cfg.launch_shift, shifted)
                captured = self._transition_block(frames, line, direction, cfg.launch_shift,
                                                  shifted, count)
                if not shifted or np.array_equal(captured[:-1, :, 0], assumed[:-1]):
                    break
                assumed = captured[:, :, 0].copy()
            else:
                raise RuntimeError("transition simulation did not settle")
            result.append(captured)
            previous = captured[-1, :, 0]
        return np.concatenate(result)

    def _free_frames(self, block, scan_out, launch_shift, shifted):
        """Fault-free frames of a block, kept for the next faults of the same session."""
        digest = hashlib.sha1(block.tobytes())
        if shifted:
            digest.update(scan_out.tobytes())
        key = (digest.hexdigest(), block.shape, bool(launch_shift), shifted)
        if key in self._frame_cache:
            return self._frame_cache[key]

        frames = {"loaded": self._pack(block)}

        # state before the last shift edge, with its scan-in bits
        if shifted:
            before = np.concatenate([block[:, :, 1:], scan_out[:, :, None]], axis=2)
            _, frames["shift"] = self._frame(self._pack(before), 1,
                                             self._pack_chains(block[:, :, 0]))
        if not launch_shift:
            frames["launched"], frames["launch"] = self._frame(frames["loaded"], 0)

        if len(self._frame_cache) >= FRAME_CACHE:
            self._frame_cache.pop(next(iter(self._frame_cache)))
        self._frame_cache[key] = frames
        return frames

    def _transition_block(self, frames, line, direction, launch_shift, shifted, count):
        loaded = frames["loaded"]
        if launch_shift:
            delay = (direction, self._driver(frames["shift"], line))
            captured, _ = self._frame(loaded, 0, line=line, delay=delay)
        else:
            launched = frames["launched"]
            if shifted:
                delay = (direction, self._driver(frames["shift"], line))
                launched, _ = self._frame(loaded, 0, line=line, delay=delay)
            delay = (direction, self._driver(frames["launch"], line))
            captured, _ = self._frame(launched, 0, line=line, delay=delay)
        return self._unpack(captured, count)


def launch_from_shift(cfg):
    """True when the edge before the first scan-enable-low edge is one cycle earlier."""
    return bool(cfg.launch_shift) or model.launch_delayed(cfg)


class ChainPlant:
    """Behavioral chains for long-chain runs, mirrored in the testbench."""

    def __init__(self, chain_len):
        self.chain_len = chain_len

    def transition_capture(self, states, tfault, cfg, init, good=None):
        raise ValueError("the chain plant takes no fault")

    def capture(self, states, fault=None, launch_shift=False):
        if fault is not None:
            raise ValueError("the chain plant takes no fault")
        f = states.astype(np.uint8)
        for _ in range(1 if launch_shift else 2):
            f = f ^ np.roll(f, -1, axis=2) ^ np.roll(f, -1, axis=1)
        return f


# ============================================================================
# Memory image
# ============================================================================

class Image:
    def __init__(self, base=0x1000):
        self.words = {}
        self.next = base
        self.regions = []

    def alloc(self, size, label, slack=0):
        address = (self.next + 63) & ~63
        self.next = address + size + slack + 64
        self.regions.append((address, address + size + slack - 1, label))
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

    def put_tables(self, session, label):
        """Seed, golden and static mask tables of a session, by address."""
        cfg = session.cfg
        seed_addr = self.alloc(16 * cfg.num_seeds, f"seeds {label}")
        for e, (prpg, mask) in enumerate(session.seeds[:cfg.num_seeds]):
            self.put64(seed_addr + 16 * e, prpg)
            self.put64(seed_addr + 16 * e + 8, mask & 0xFFFF_FFFF)
        golden_addr = self.alloc(8 * cfg.num_windows, f"goldens {label}")
        for e, golden in enumerate(session.goldens):
            self.put64(golden_addr + 8 * e, golden)
        mask_addr = self.alloc(64, f"mask {label}")
        for w in range(8):
            self.put64(mask_addr + 8 * w,
                       model.bits_to_int(session.static_mask[64 * w:64 * (w + 1)]))
        return seed_addr, golden_addr, mask_addr

    def put_descriptor(self, address, word0, cfg, table_addrs):
        seed_addr, golden_addr, mask_addr = table_addrs
        self.put64(address, word0)
        self.put64(address + 8, cfg.window & 0xFFFF)
        self.put64(address + 16, seed_addr)
        self.put64(address + 24, golden_addr)
        self.put64(address + 32, mask_addr)
        for w in range(5, 8):
            self.put64(address + 8 * w, 0)

    def program_lines(self, desc_base):
        """program_base and region lines that open a case's settings."""
        return [line("program_base", [desc_base])] + [
            line("region", [low, high], label.replace(" ", "_"))
            for low, high, label in self.regions]


def desc_word0(domain, cfg, weight, last):
    word = 0
    word |= (cfg.reseed & 0xFF) << 48
    word |= (1 if cfg.launch_shift else 0) << 46
    word |= (1 if cfg.window_reset else 0) << 45
    word |= (cfg.settle & 0x3) << 43
    word |= ((cfg.divider - 1) & 0x7) << 40
    word |= ((cfg.chain_len - 1) & 0xFF) << 32
    word |= (cfg.patterns & 0xFFFF) << 16
    word |= (weight & 0xFF) << 8
    word |= (1 if last else 0) << 7
    word |= domain & 0x3
    return word


# ============================================================================
# Sessions and cases
# ============================================================================

class Session:
    def __init__(self, domain, cfg, seeds, static_mask, weight=1, fault=None,
                 xprone_unmasked=False, shared=None, tfault=None, init=None):
        self.domain = domain
        self.cfg = cfg
        self.seeds = seeds
        self.static_mask = static_mask
        self.weight = weight
        self.fault = fault
        self.xprone_unmasked = xprone_unmasked
        self.shared = shared
        self.tfault = tfault
        self.init = init
        self.goldens = None
        self.verdict = "PASS"
        self.detected = 0
        self.reported = True


class Case:
    image_class = Image

    def __init__(self, name, plant, tables):
        self.name = name
        self.plant = plant
        self.tables = tables
        self.sessions = []
        self.settings = []
        self.expect_lines = []
        self.golden_cache = {}
        self.result = None

    def set(self, key, *values, label="-"):
        fields = list(values) + [0] * (NUM_FIELDS - len(values))
        self.settings.append((key, fields, label))

    def add(self, session):
        self.sessions.append(session)
        return session

    def _good(self, session):
        key = id(session.shared) if session.shared is not None else id(session)
        key = (key, bool(session.cfg.launch_shift))
        if key not in self.golden_cache:
            cfg = session.cfg
            bits = model.scan_in_bits(self.tables, cfg, session.seeds)
            states = np.stack([model.loaded_state(bits[p], cfg.chain_len)
                               for p in range(cfg.patterns)])
            self.golden_cache[key] = (states, self.plant.capture(
                states, launch_shift=cfg.launch_shift))
        return self.golden_cache[key]

    def responses(self, session):
        """Loaded states, fault-free responses and faulty responses (None without a fault)."""
        cfg = session.cfg
        states, good = self._good(session)
        if session.fault is not None and session.tfault is not None:
            raise ValueError("a session takes one fault")
        bad = None
        if session.fault is not None:
            bad = self.plant.capture(states, session.fault, launch_shift=cfg.launch_shift)
        if session.tfault is not None:
            if session.init is None:
                raise ValueError("a transition fault session needs the plant state before it")
            bad = self.plant.transition_capture(states, session.tfault, cfg, session.init, good)
        return states, good, bad

    def evaluate(self, session):
        _, good, bad = self.responses(session)
        self.judge(session, good, bad)

    def judge(self, session, good, bad, depth=model.FAIL_FIFO_DEPTH):
        cfg = session.cfg
        session.goldens = model.run_session(self.tables, cfg, session.seeds,
                                            session.static_mask, good)
        if session.xprone_unmasked:
            # The golden assumes the random source reads zero, which the
            # testbench never holds for a whole session.
            golden_mask = session.static_mask.copy()
            golden_mask[list(X_PRONE_CHAINS)] = 0
            session.goldens = model.run_session(self.tables, cfg, session.seeds,
                                                golden_mask, good)
            session.static_mask = golden_mask
            session.verdict = "FAIL"
            session.detected = 1
            # every window fails, with a signature nobody can predict
            session.fail_entries = [(w, cfg.window_last_pattern(w), None)
                                    for w in range(min(cfg.num_windows, 8))]
        if bad is not None:
            observed = (1 - session.static_mask)[None, :, None]
            session.detected = int(np.any((bad ^ good) & observed))
            snapshots = model.run_session(self.tables, cfg, session.seeds,
                                          session.static_mask, bad)
            entries, _, failed = model.fail_log(snapshots, session.goldens, depth=depth, cfg=cfg)
            session.verdict = "FAIL" if failed else "PASS"
            session.fail_entries = entries

    def faillog_lines(self, session):
        lines = []
        for window, last, signature in getattr(session, "fail_entries", []):
            if signature is None:
                lines.append(line("faillog", [session.domain, window, last, 0, 0, 1], "unknown"))
            else:
                lines.append(line("faillog", [session.domain, window, last,
                                              signature & 0xFFFF_FFFF, signature >> 32]))
        return lines

    def write(self, directory, program_base=0x1000):
        image = self.image_class(base=program_base)
        count = len(self.sessions)
        desc_base = image.alloc(64 * count, "descriptors")
        tables_of = {}
        for k, s in enumerate(self.sessions):
            cfg = s.cfg
            key = id(s.shared) if s.shared is not None else id(s)
            if key not in tables_of:
                tables_of[key] = image.put_tables(s, k)
            image.put_descriptor(desc_base + 64 * k,
                                 desc_word0(s.domain, cfg, s.weight, k == count - 1),
                                 cfg, tables_of[key])
        image.write(os.path.join(directory, f"{self.name}.mem"))

        labels = {label: (low, high) for low, high, label in image.regions}
        with open(os.path.join(directory, f"{self.name}.cfg"), "w") as f:
            f.writelines(image.program_lines(desc_base))
            for key, fields, label in self.settings:
                if key == "slverr":
                    f.write(line("slverr", labels[label], label.replace(" ", "_")))
                else:
                    f.write(line(key, fields, label))
            if any(key == "channel_check" for key, _, _ in self.settings):
                for s in self.sessions:
                    f.write(line("tables", [s.domain, s.cfg.num_seeds, s.cfg.num_windows]))
            for key, values, label in plant_lines(self.name, self.plant, self.sessions,
                                                  directory):
                f.write(line(key, values, label))
            f.write(line("end", []))

        with open(os.path.join(directory, f"{self.name}.exp"), "w") as f:
            for k, s in enumerate(self.sessions):
                if not s.reported:
                    continue
                f.write(line("session", [k, s.domain, VERDICT[s.verdict], s.detected,
                                         s.cfg.patterns, model.pattern_cycles(s.cfg)], s.verdict))
                f.writelines(self.faillog_lines(s))
            alarm = any(s.verdict != "PASS" for s in self.sessions if s.reported)
            result = self.result or ("FAIL" if alarm else "PASS")
            alarm = alarm or result != "PASS"
            f.write(line("alarm", [int(alarm)]))
            f.write(line("result", [PROG_RESULT[result]], result))
            f.write(line("end", []))


def plant_lines(name, plant, sessions, directory):
    """fault, tfault and init lines of a case, with its initial state files."""
    lines = []
    per_domain = [0] * NUM_DOMAINS
    init_files = 0
    for s in sessions:
        index = per_domain[s.domain]
        if s.fault is not None:
            net, value = s.fault
            lines.append(("fault", [s.domain, index, net, value],
                          f"u_plant{s.domain}.{plant.net_names[net]}"))
        if s.tfault is not None:
            net, direction = s.tfault
            lines.append(("tfault", [s.domain, index, net, direction],
                          f"u_plant{s.domain}.{plant.net_names[net]}"))
        if s.init is not None:
            lines.append(("init", [s.domain, index, init_files], "-"))
            write_init(os.path.join(directory, f"{name}_init{init_files}.hex"), s.init)
            init_files += 1
        per_domain[s.domain] += 1
    return lines


def insert_lines(path, lines):
    """Puts lines ahead of the closing end line of a written case file."""
    with open(path) as f:
        text = f.readlines()
    end = next(k for k in range(len(text) - 1, -1, -1) if text[k].startswith("end "))
    text[end:end] = lines
    with open(path, "w") as f:
        f.writelines(text)


def write_init(path, state):
    """Plant state (512, L), one chain a line, bit i = flop f[i]."""
    state = np.asarray(state, dtype=np.uint8)
    digits = (state.shape[1] + 3) // 4
    with open(path, "w") as f:
        for c in range(NUM_CHAINS):
            f.write(f"{model.bits_to_int(state[c]):0{digits}x}\n")


def random_init(rng, chain_len):
    """Random plant state (512, L) before a session."""
    words = [rng.getrandbits(chain_len) for _ in range(NUM_CHAINS)]
    return np.array([[(word >> i) & 1 for i in range(chain_len)] for word in words],
                    dtype=np.uint8)


def random_seeds(rng, count, mask_seed=False):
    return [(rng.getrandbits(64) | 1, rng.getrandbits(32) if mask_seed else 0)
            for _ in range(count)]


def xprone_mask():
    mask = np.zeros(NUM_CHAINS, dtype=np.uint8)
    mask[list(X_PRONE_CHAINS)] = 1
    return mask


def make_cases(gate_plant, chain_plant, tables, rng, fault_count):
    cases = []
    length = gate_plant.chain_len

    def gate_case(name):
        case = Case(name, gate_plant, tables)
        case.set("plant", 0, length)
        return case

    # key-off program, one domain
    case = gate_case("keyoff_one")
    cfg = model.SessionCfg(patterns=8, chain_len=length, divider=1, settle=1,
                           window=4, reseed=2, window_reset=False)
    case.add(Session(0, cfg, random_seeds(rng, cfg.num_seeds, True), xprone_mask()))
    case.set("trigger", 1)
    cases.append(case)

    # key-off program, four domains at once
    case = gate_case("keyoff_all")
    for d in range(NUM_DOMAINS):
        cfg = model.SessionCfg(patterns=6 + 2 * d, chain_len=length, divider=1 + (d % 2),
                               settle=d % 3, window=3, reseed=1 + d, window_reset=bool(d % 2))
        case.add(Session(d, cfg, random_seeds(rng, cfg.num_seeds, True), xprone_mask()))
    case.set("trigger", 1)
    case.set("budget", 16)
    cases.append(case)

    # X-prone chain unmasked, then masked
    case = gate_case("xprone")
    cfg = model.SessionCfg(patterns=6, chain_len=length, window=6, reseed=3)
    seeds = random_seeds(rng, cfg.num_seeds)
    case.add(Session(1, cfg, seeds, xprone_mask(), xprone_unmasked=True))
    case.add(Session(1, cfg, seeds, xprone_mask()))
    case.set("trigger", 1)
    cases.append(case)

    # one stuck-at fault, diagnosis windows
    case = gate_case("fault_one")
    cfg = model.SessionCfg(patterns=8, chain_len=length, window=1, reseed=4, window_reset=True)
    seeds = random_seeds(rng, cfg.num_seeds)
    fault = None
    probe = Case("probe", gate_plant, tables)
    for candidate in gate_plant.sample_faults(rng, 50):
        trial = probe.add(Session(2, cfg, seeds, xprone_mask(), fault=candidate))
        probe.evaluate(trial)
        if trial.verdict == "FAIL":
            fault = candidate
            break
    case.add(Session(2, cfg, seeds, xprone_mask(), fault=fault))
    case.add(Session(2, cfg, seeds, xprone_mask()))
    case.set("trigger", 1)
    cases.append(case)

    # two sessions back to back on one domain
    case = gate_case("back_to_back")
    for _ in range(2):
        cfg = model.SessionCfg(patterns=5, chain_len=length, window=2, reseed=2)
        case.add(Session(3, cfg, random_seeds(rng, cfg.num_seeds, True), xprone_mask()))
    case.set("trigger", 1)
    cases.append(case)

    # tables shorter than two entries
    case = gate_case("short_tables")
    shapes = [(1, 8, 255, 0), (5, 8, 255, 1), (1, 1, 1, 2), (3, 255, 4, 3)]
    for patterns, window, reseed, d in shapes:
        cfg = model.SessionCfg(patterns=patterns, chain_len=length, window=window, reseed=reseed)
        case.add(Session(d, cfg, random_seeds(rng, cfg.num_seeds, True), xprone_mask()))
    case.set("trigger", 1)
    case.set("budget", 16)
    cases.append(case)

    # SLVERR on a seed table ends that session with ERROR
    case = gate_case("slverr_seed")
    cfg = model.SessionCfg(patterns=8, chain_len=length, window=4, reseed=1)
    bad = case.add(Session(0, cfg, random_seeds(rng, cfg.num_seeds), xprone_mask()))
    bad.verdict = "ERROR"
    case.add(Session(0, cfg, random_seeds(rng, cfg.num_seeds), xprone_mask()))
    case.set("trigger", 1)
    case.set("slverr", label="seeds 0")
    cases.append(case)

    # CRC error injected on a write to the endpoint, with status polls
    case = gate_case("crc_inject")
    cfg = model.SessionCfg(patterns=6, chain_len=length, window=2, reseed=1)
    case.add(Session(1, cfg, random_seeds(rng, cfg.num_seeds), xprone_mask()))
    case.set("trigger", 1)
    case.set("inject", 1, 1)
    case.set("status_timeout", 0x40)
    cases.append(case)

    # rst_ack stuck low: reset timeout, domain left isolated
    case = gate_case("rst_stuck")
    cfg = model.SessionCfg(patterns=4, chain_len=length, window=4, reseed=4)
    stuck = case.add(Session(0, cfg, random_seeds(rng, cfg.num_seeds), xprone_mask()))
    stuck.verdict = "ERROR"
    case.set("trigger", 1)
    case.set("rst_stuck", 0)
    case.set("hs_timeout", 0x10)
    cases.append(case)

    # rst_n alone in mid-program, then the program again
    case = gate_case("rst_mid")
    cfg = model.SessionCfg(patterns=40, chain_len=length, window=8, reseed=1)
    case.add(Session(2, cfg, random_seeds(rng, cfg.num_seeds), xprone_mask()))
    case.set("trigger", 1)
    case.set("rst_mid", 2, 12)
    case.set("latency", 60, 100)
    cases.append(case)

    # reseed stalls with slow memory, long chains
    case = Case("reseed_stall", chain_plant, tables)
    case.set("plant", 1, chain_plant.chain_len)
    for d in range(NUM_DOMAINS):
        cfg = model.SessionCfg(patterns=24, chain_len=chain_plant.chain_len, divider=1, settle=2,
                               window=1, reseed=1, window_reset=True)
        case.add(Session(d, cfg, random_seeds(rng, cfg.num_seeds, True),
                         np.zeros(NUM_CHAINS, dtype=np.uint8)))
    case.set("trigger", 1)
    case.set("budget", 16)
    case.set("latency", 100, 100)
    case.set("stall_check", 1)
    cases.append(case)

    # sampled stuck-at faults against kyupy
    case = gate_case("faults300")
    cfg = model.SessionCfg(patterns=16, chain_len=length, window=16, reseed=4)
    shared = object()
    seeds = random_seeds(rng, cfg.num_seeds)
    faults = gate_plant.sample_faults(rng, fault_count)
    for k, fault in enumerate(faults):
        case.add(Session(k % NUM_DOMAINS, cfg, seeds, xprone_mask(), fault=fault, shared=shared))
    case.set("trigger", 1)
    case.set("budget", 16)
    case.set("latency", 0, 8)
    case.set("agreement", 99)
    case.set("stall_limit", 1000)
    case.set("watchdog", 4_000_000)
    cases.append(case)

    # Short sessions back to back on all domains, most of them failing, so
    # fail drains and seed pushes meet. No pattern may wait for a status poll.
    case = gate_case("credit_stall")
    shared = object()
    seeds = random_seeds(rng, cfg.num_seeds)
    for k, fault in enumerate(faults[:48]):
        case.add(Session(k % NUM_DOMAINS, cfg, seeds, xprone_mask(), fault=fault, shared=shared))
    case.set("trigger", 1)
    case.set("budget", 16)
    case.set("latency", 0, 8)
    case.set("agreement", 99)
    case.set("stall_limit", 1000)
    cases.append(case)

    for case in cases:
        started = time.time()
        for session in case.sessions:
            if session.goldens is None:
                case.evaluate(session)
        print(f"top_gen: {case.name}: {len(case.sessions)} sessions, "
              f"{time.time() - started:.1f} s", flush=True)
    return cases


def masking_seed(tables, rng, chain, chain_len):
    """Mask seed whose expansion masks one chain on every unload pulse."""
    while True:
        seed = rng.getrandbits(32) | 1
        state = seed
        states = []
        for _ in range(chain_len):
            states.append(state)
            state = model.mask_prpg_step(state)
        masks = model.expand_mask(tables, model.int_to_bits(states, model.MASK_PRPG_W))
        if np.all(masks[:, chain] == 1):
            return seed


def make_review_cases(gate_plant, chain_plant, tables, rng):
    cases = []
    length = gate_plant.chain_len

    def gate_case(name):
        case = Case(name, gate_plant, tables)
        case.set("plant", 0, length)
        case.set("trigger", 1)
        return case

    def session(case, domain, patterns, window=2, reseed=2, weight=1, **kwargs):
        cfg = model.SessionCfg(patterns=patterns, chain_len=length, window=window, reseed=reseed,
                               **kwargs)
        return case.add(Session(domain, cfg, random_seeds(rng, cfg.num_seeds, True),
                                xprone_mask(), weight=weight))

    # software abort while the second START on one domain is on the ring
    case = gate_case("abort_start")
    session(case, 3, 5)
    session(case, 3, 5).verdict = "ABORT"
    case.set("abort", 1, 0, 3, 2)
    case.result = "ABORTED"
    cases.append(case)

    # abort_req a few cycles after the second START, so the START can land
    case = gate_case("abort_start_late")
    session(case, 2, 5)
    session(case, 2, 5).verdict = "ABORT"
    case.set("abort", 0, 0, 2, 2, 12)
    case.result = "ABORTED"
    cases.append(case)

    # four domains under a budget that holds two sessions at most
    case = gate_case("budget_four")
    weights = (5, 4, 3, 2)
    for _ in range(2):
        for d in range(NUM_DOMAINS):
            session(case, d, 6 + 2 * d, weight=weights[d])
    for d in range(NUM_DOMAINS):
        case.set("weight", d, weights[d])
    case.set("budget", 9)
    case.set("budget_check", 1)
    cases.append(case)

    # Power glitch of domain 1 mid-shift. The head of the queue waits on domain
    # 0 during the glitch, so no descriptor for domain 1 is examined then.
    case = gate_case("pwr_glitch")
    session(case, 1, 12, weight=3).verdict = "ERROR"
    session(case, 0, 60, weight=4)
    session(case, 0, 6, weight=4)
    session(case, 1, 6, weight=4)
    case.set("budget", 7)
    case.set("pwr_glitch", 1, 4, 120)
    cases.append(case)

    # final STATUS of domain 2 corrupted on the node 3 to host link
    case = gate_case("status_flip")
    session(case, 2, 6)
    case.set("status_flip", 2, 9)
    case.set("status_timeout", 0x40)
    cases.append(case)

    # one attempt, CRC error on a seed write: ERROR, then the next session runs
    case = gate_case("seed_link_error")
    session(case, 1, 12, window=4, reseed=1).verdict = "ERROR"
    session(case, 1, 6, window=2, reseed=1)
    case.set("attempt_limit", 1)
    case.set("inject", 1, 1, 3)
    case.set("link_errors", 1 << 8)
    cases.append(case)

    # descriptor heavier than the whole budget, skipped and reported ERROR
    case = gate_case("skip_heavy")
    session(case, 0, 6, weight=12).verdict = "ERROR"
    session(case, 1, 6, weight=2)
    case.set("budget", 9)
    cases.append(case)

    # descriptor with a pattern count of zero between two good ones, skipped
    # and reported ERROR. It has no tables, so the model is not run for it.
    case = gate_case("skip_invalid")
    session(case, 0, 6)
    invalid = session(case, 1, 0)
    invalid.verdict = "ERROR"
    invalid.goldens = []
    session(case, 2, 6)
    cases.append(case)

    # descriptor for a domain that is powered down when it is examined,
    # skipped and reported NOT_RUN (power held off by the testbench)
    case = gate_case("skip_unpowered")
    session(case, 0, 12)
    session(case, 2, 6).verdict = "NOT_RUN"
    session(case, 1, 6)
    cases.append(case)

    # ring load per link, four domains reseeding every pattern
    for settle, limit in ((0, 85), (2, 75)):
        for window in (1, 16):
            case = Case(f"link_s{settle}_w{window}", chain_plant, tables)
            case.set("plant", 1, chain_plant.chain_len)
            case.set("trigger", 1)
            for d in range(NUM_DOMAINS):
                cfg = model.SessionCfg(patterns=48, chain_len=chain_plant.chain_len, divider=1,
                                       settle=settle, window=window, reseed=1,
                                       window_reset=True)
                case.add(Session(d, cfg, random_seeds(rng, cfg.num_seeds, True),
                                 np.zeros(NUM_CHAINS, dtype=np.uint8)))
            case.set("budget", 16)
            case.set("stall_check", 1)
            case.set("link_load", limit)
            cases.append(case)

    # abort_req mid-shift
    case = gate_case("abort_shift")
    session(case, 0, 40).verdict = "ABORT"
    case.set("abort", 0, 1, 0, 10)
    case.result = "ABORTED"
    cases.append(case)

    # unlock over JTAG while a program runs, then lockout
    case = gate_case("auth_unlock")
    session(case, 0, 400, window=50, reseed=50)
    case.set("auth", 1)
    case.set("watchdog", 1_000_000)
    cases.append(case)

    # descriptor read answered with SLVERR
    case = gate_case("slverr_desc")
    session(case, 0, 4).reported = False
    case.set("slverr", label="descriptors")
    case.result = "DESC_ERROR"
    cases.append(case)

    # tester session on endpoint 0 found busy at program start
    case = gate_case("tester_session")
    session(case, 0, 6)
    case.set("auth", 2)
    case.set("watchdog", 1_000_000)
    cases.append(case)

    # rst_n with several seed bursts outstanding, stale beats after the release
    case = gate_case("rst_stale")
    for d in range(NUM_DOMAINS):
        session(case, d, 40, window=8, reseed=1)
    case.set("budget", 16)
    case.set("rst_mid", 1, 10, 3)
    case.set("latency", 150, 250)
    cases.append(case)

    # per-pattern mask seed covering X-prone chain 30 in one unload only
    x_chain = X_PRONE_CHAINS[0]
    x_pattern = 4
    for name, masked in (("xmask_seed", True), ("xmask_cleared", False)):
        case = gate_case(name)
        cfg = model.SessionCfg(patterns=8, chain_len=length, window=2, reseed=2,
                               window_reset=True)
        seeds = [(rng.getrandbits(64) | 1, 0) for _ in range(cfg.num_seeds)]
        entry = x_pattern // cfg.reseed
        seeds[entry] = (seeds[entry][0], masking_seed(tables, rng, x_chain, length)
                        if masked else 0)
        static_mask = xprone_mask()
        static_mask[x_chain] = 0
        s = case.add(Session(2, cfg, seeds, static_mask))
        if not masked:
            s.verdict = "FAIL"
            s.detected = 1
            window = x_pattern // cfg.window
            s.fail_entries = [(window, cfg.window_last_pattern(window), None)]
        case.set("xwindow", 2, x_pattern)
        cases.append(case)

    # BUDGET lowered from 9 to 5 in the decision cycle of the second admission,
    # below the held 4 plus the admitted 3, and put back once both have started
    case = gate_case("budget_race")
    session(case, 0, 24, weight=4)
    session(case, 1, 6, weight=3)
    case.set("weight", 0, 4)
    case.set("weight", 1, 3)
    case.set("budget", 9)
    case.set("budget_check", 1)
    case.set("budget_race", 5)
    cases.append(case)

    for case in cases:
        for session_item in case.sessions:
            if session_item.goldens is None:
                case.evaluate(session_item)
        print(f"top_gen: {case.name}: {len(case.sessions)} sessions", flush=True)
    return cases


def make_channel_cases(gate_plant, tables, rng):
    cases = []
    length = gate_plant.chain_len

    def gate_case(name):
        case = Case(name, gate_plant, tables)
        case.set("plant", 0, length)
        case.set("trigger", 1)
        case.set("channel_check", 1)
        case.set("budget", 16)
        return case

    def session(case, domain, patterns, window, reseed):
        cfg = model.SessionCfg(patterns=patterns, chain_len=length, window=window, reseed=reseed)
        return case.add(Session(domain, cfg, random_seeds(rng, cfg.num_seeds, True),
                                xprone_mask()))

    # program started by CTRL.SW_START
    case = gate_case("sw_start")
    session(case, 1, 6, 3, 2)
    session(case, 3, 4, 2, 1)
    case.set("sw_start", 1)
    cases.append(case)

    # Status timeout of 4 cycles, so a poll is due long before the previous
    # one returns
    case = gate_case("poll_single")
    session(case, 0, 12, 4, 1)
    session(case, 2, 10, 2, 2)
    case.set("status_timeout", 4)
    case.set("polls_expected", 1)
    cases.append(case)

    # one-entry golden or seed tables behind slow reads, two rounds
    case = gate_case("short_preload")
    shapes = [(1, 8, 1), (3, 4, 1), (2, 2, 1), (4, 255, 2), (5, 2, 8), (1, 1, 1), (3, 3, 1),
              (6, 8, 2)]
    for k, (patterns, window, reseed) in enumerate(shapes):
        session(case, k % NUM_DOMAINS, patterns, window, reseed)
    case.set("latency", 0, 150)
    cases.append(case)

    for case in cases:
        for session_item in case.sessions:
            if session_item.goldens is None:
                case.evaluate(session_item)
        print(f"top_gen: {case.name}: {len(case.sessions)} sessions", flush=True)
    return cases


def write_plant_check(plant, rng, directory, patterns=4):
    """Loaded states with kyupy responses, fault-free and with one fault."""
    states = np.array([[[rng.getrandbits(1) for _ in range(plant.chain_len)]
                        for _ in range(NUM_CHAINS)] for _ in range(patterns)], dtype=np.uint8)
    fault = plant.sample_faults(rng, 1)[0]
    runs = [plant.capture(states), plant.capture(states, fault)]

    def word(bits):
        return f"{model.bits_to_int(bits):x}"

    with open(os.path.join(directory, "plant_check.txt"), "w") as f:
        f.write(f"{patterns} {plant.chain_len} {fault[0]:x} {fault[1]:x}\n")
        for p in range(patterns):
            f.write("\n".join(word(states[p, c]) for c in range(NUM_CHAINS)) + "\n")
            for run in runs:
                f.write("\n".join(word(run[p, c]) for c in range(NUM_CHAINS)) + "\n")


def fix_hash_seed():
    # kyupy orders some nets through hashed sets, so the gate table and the
    # sampled faults only repeat from run to run with a fixed hash seed.
    if os.environ.get("PYTHONHASHSEED") != "0":
        os.environ["PYTHONHASHSEED"] = "0"
        os.execv(sys.executable, [sys.executable] + sys.argv)


def checked_plant(args, program):
    """Gate plant of the arguments, stopped if the gate table already written differs."""
    plant = GatePlant(args.netlist, args.chain_len)
    plant.check_gate_table(args.outdir, program)
    return plant


def plant_parser(description):
    """Arguments shared by the generators that build the gate plant."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("outdir")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--chain-len", type=int, default=8)
    return parser


def main():
    fix_hash_seed()

    parser = plant_parser("top-level test programs")
    parser.add_argument("--long-chain-len", type=int, default=32)
    parser.add_argument("--tables", default=None)
    parser.add_argument("--faults", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plant-only", action="store_true")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    tables = model.load_tables(args.tables)
    gate_plant = GatePlant(args.netlist, args.chain_len)
    gate_plant.write_tables(args.outdir)
    write_plant_check(gate_plant, rng, args.outdir)
    chain_plant = ChainPlant(args.long_chain_len)
    if args.plant_only:
        return
    cases = make_cases(gate_plant, chain_plant, tables, rng, args.faults)
    cases += make_review_cases(gate_plant, chain_plant, tables, random.Random(args.seed + 1))
    cases += make_channel_cases(gate_plant, tables, random.Random(args.seed + 2))
    # Imported here because the trigger cases import this module in turn
    import top_gen_triggers
    cases += top_gen_triggers.make_trigger_cases(gate_plant, chain_plant, tables,
                                                 random.Random(args.seed + 4))
    cases += make_reset_cases(gate_plant, tables, random.Random(args.seed + 3))
    cases += top_diag.make_cases(gate_plant, chain_plant, tables, cases, args.outdir,
                                 random.Random(args.seed + 3))
    for case in cases:
        case.write(args.outdir)
    print(f"top_gen: {len(gate_plant.gate_rows)} gates, {len(gate_plant.net_names)} nets, "
          f"{len(gate_plant.fault_sites)} fault sites")


if __name__ == "__main__":
    main()
