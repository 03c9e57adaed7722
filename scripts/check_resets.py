#!/usr/bin/env python3
# ============================================================================
# check_resets.py
# Reset structure query on a synthesized netlist
# ============================================================================

import argparse
import fnmatch
import gzip
import json
import re
import sys
from collections import Counter
from pathlib import Path

RESET_PORTS = ("por_n", "rst_n", "trst_n")

# Reset synchronizer wrappers and the data synchronizer, with their stage register
RESET_SYNC_MODULES = ("jlb_rst_sync", "jlb_rst_sample")
DATA_SYNC_MODULES = ("jlb_sync2",)
STAGE_REGISTERS = {"jlb_rst_sync": "stage_q", "jlb_rst_sample": "stage_q", "jlb_sync2": "sync_q"}

# A synchronizer that samples its request releases and asserts on clock edges
SAMPLED_MODULES = ("jlb_rst_sample",)


# ----------------------------------------------------------------------------
# Liberty
# ----------------------------------------------------------------------------


def open_text(path):
    if str(path).endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def pin_names(expression):
    return set(re.findall(r"[A-Za-z_][A-Za-z0-9_]*", expression))


def read_liberty(paths):
    """Cell kinds: sequential cells with their clock and asynchronous pins,
    and the one-input cells that pass a net on (buffers and inverters)."""
    cells = {}
    for path in paths:
        cell = None
        pin = None
        group = None
        depth = 0
        with open_text(path) as text:
            for line in text:
                stripped = line.strip()
                opened = stripped.count("{")
                closed = stripped.count("}")
                match = re.match(r"cell\s*\(\s*\"?([^\s\")]+)\"?\s*\)", stripped)
                if match and depth == 1:
                    cell = {"name": match.group(1), "pins": {}, "async": set(), "clock": set(),
                            "sequential": False}
                    cells[cell["name"]] = cell
                elif cell is not None and depth == 2:
                    match = re.match(r"(pin|ff|latch)\s*\(\s*\"?([^\")]*)\"?\s*\)", stripped)
                    if match:
                        group = match.group(1)
                        if group == "pin":
                            pin = {"direction": None, "function": None}
                            cell["pins"][match.group(2).strip()] = pin
                        else:
                            cell["sequential"] = True
                elif cell is not None and depth == 3 and group is not None:
                    match = re.match(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", stripped)
                    if match:
                        key, value = match.group(1), match.group(2).strip()
                        if group == "pin" and key in ("direction", "function"):
                            pin[key] = value
                        elif group != "pin" and key in ("clear", "preset"):
                            cell["async"] |= pin_names(value)
                        elif group != "pin" and key in ("clocked_on", "enable"):
                            cell["clock"] |= pin_names(value)
                depth += opened - closed
                if depth <= 2:
                    group = None if depth < 2 or closed else group
                if depth <= 1:
                    cell = None
    for cell in cells.values():
        inputs = [name for name, pin in cell["pins"].items() if pin["direction"] == "input"]
        outputs = [name for name, pin in cell["pins"].items() if pin["direction"] == "output"]
        cell["inputs"] = inputs
        cell["outputs"] = outputs
        cell["pass"] = None
        if not cell["sequential"] and not inputs and len(outputs) == 1:
            function = (cell["pins"][outputs[0]]["function"] or "").replace(" ", "")
            if function in ("0", "1"):
                cell["pass"] = "tie"
        elif not cell["sequential"] and len(inputs) == 1 and len(outputs) == 1:
            function = (cell["pins"][outputs[0]]["function"] or "").replace(" ", "")
            if function in (inputs[0], f"({inputs[0]})"):
                cell["pass"] = "buffer"
            elif function in (f"!{inputs[0]}", f"!({inputs[0]})", f"({inputs[0]})'", f"{inputs[0]}'"):
                cell["pass"] = "inverter"
    return cells


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------


class Netlist:
    def __init__(self, path, top, library):
        with open(path) as handle:
            design = json.load(handle)
        module = design["modules"][top]
        self.library = library
        self.cells = module["cells"]
        self.driver = {}
        self.port_of = {}
        for name, port in module["ports"].items():
            if port["direction"] == "input":
                for index, bit in enumerate(port["bits"]):
                    self.driver[bit] = ("port", name, index)
                    self.port_of[bit] = name
        for name, cell in self.cells.items():
            kind = library.get(cell["type"])
            if kind is None:
                raise SystemExit(f"check_resets: cell type {cell['type']} of {name} not in the libraries")
            for pin in kind["outputs"]:
                for bit in cell["connections"].get(pin, []):
                    self.driver[bit] = ("cell", name, pin)

    def kind(self, name):
        return self.library[self.cells[name]["type"]]

    def pin_bit(self, name, pin):
        bits = self.cells[name]["connections"].get(pin, [])
        return bits[0] if bits else "z"

    def pass_back(self, bit):
        """Follows a net back through buffers and inverters to its source.
        Polarity is not judged: a register may drive its reset net from either
        output, and synthesis keeps the polarity of what it stores."""
        inverted = False
        while not isinstance(bit, str):
            source = self.driver.get(bit)
            if source is None or source[0] == "port":
                return bit, source, inverted
            kind = self.kind(source[1])
            if kind["pass"] == "tie":
                return "tie", None, inverted
            if kind["pass"] is None:
                return bit, source, inverted
            inverted ^= kind["pass"] == "inverter"
            bit = self.pin_bit(source[1], kind["inputs"][0])
        return bit, None, inverted

    def cone(self, bit):
        """Sources of a net through combinational cells: ports, constants and
        outputs of sequential cells."""
        sources = set()
        seen = set()
        stack = [bit]
        while stack:
            bit = stack.pop()
            if isinstance(bit, str):
                continue
            if bit in seen:
                continue
            seen.add(bit)
            source = self.driver.get(bit)
            if source is None:
                sources.add(("undriven", bit))
            elif source[0] == "port":
                sources.add(("port", source[1]))
            elif self.kind(source[1])["pass"] == "tie":
                continue
            elif self.kind(source[1])["sequential"]:
                sources.add(("cell", source[1]))
            else:
                for pin in self.kind(source[1])["inputs"]:
                    stack.append(self.pin_bit(source[1], pin))
        return sources


# ----------------------------------------------------------------------------
# Synchronizers of the source
# ----------------------------------------------------------------------------


def read_instances(path, top):
    """Instance paths by module, from a listing of the design elaborated with
    one module per instance (module$top.path)."""
    instances = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(rf"\s*(\w+)\${re.escape(top)}\.(\S+)\s*$", line)
        if match:
            instances.setdefault(match.group(1), []).append(match.group(2))
    return instances


def register_of(cell_name):
    """Instance path, register name and bit of a register cell named as
    path.register[bit]$suffix."""
    base = cell_name.split("$")[0]
    match = re.match(r"(.*)\.([A-Za-z_]\w*)(?:\[(\d+)\])?$", base)
    if not match:
        return None
    return match.group(1), match.group(2), int(match.group(3) or 0)


class Synchronizers:
    def __init__(self, netlist, instances):
        self.module_of = {}
        for module in RESET_SYNC_MODULES + DATA_SYNC_MODULES:
            for path in instances.get(module, []):
                self.module_of[path] = module
        self.stages = {}
        for name, cell in netlist.cells.items():
            if not netlist.kind(name)["sequential"]:
                continue
            register = register_of(name)
            if register is None or register[0] not in self.module_of:
                continue
            path, variable, bit = register
            if variable != STAGE_REGISTERS[self.module_of[path]]:
                continue
            self.stages.setdefault(path, []).append((bit, name))
        self.last = {}
        for path, stages in self.stages.items():
            self.last[max(stages)[1]] = path

    def instance_of(self, cell_name):
        register = register_of(cell_name)
        if register is None:
            return None
        path = register[0]
        while path:
            if path in self.module_of:
                return path
            path = path.rpartition(".")[0]
        return None

    def reset_output(self, cell_name):
        path = self.last.get(cell_name)
        return path if path is not None and self.module_of[path] in RESET_SYNC_MODULES else None

    def data_output(self, cell_name):
        path = self.last.get(cell_name)
        return path if path is not None and self.module_of[path] in DATA_SYNC_MODULES else None


# ----------------------------------------------------------------------------
# Queries
# ----------------------------------------------------------------------------


def async_pins(netlist, name):
    kind = netlist.kind(name)
    for pin in sorted(kind["async"]):
        bit = netlist.pin_bit(name, pin)
        if not isinstance(bit, str) and netlist.pass_back(bit)[0] != "tie":
            yield pin, bit


def source_text(netlist, source):
    if source is None:
        return "undriven"
    if source[0] == "port":
        return source[1]
    return f"{source[1]}/{source[2]}"


def check_async(netlist, syncs):
    """Every asynchronous reset or set pin, with the verdict on its net."""
    rows = []
    for name in netlist.cells:
        if not netlist.kind(name)["sequential"]:
            continue
        for pin, bit in async_pins(netlist, name):
            _, source, _ = netlist.pass_back(bit)
            if source is not None and source[0] == "port" and source[1] in RESET_PORTS:
                rows.append((name, pin, "port", source[1], True))
                continue
            if source is not None and source[0] == "cell" and syncs.reset_output(source[1]):
                rows.append((name, pin, "synchronizer", syncs.reset_output(source[1]), True))
                continue

            # Logic ahead of a reset synchronizer's own flops is allowed when it
            # only combines reset ports and synchronizer outputs
            instance = syncs.instance_of(name)
            sources = netlist.cone(bit)
            clean = all(
                (kind == "port" and item in RESET_PORTS)
                or (kind == "cell" and (syncs.reset_output(item) or syncs.data_output(item)))
                for kind, item in sources)
            described = ", ".join(sorted(item if kind == "port" else str(item) for kind, item in sources))
            if instance is not None and syncs.module_of[instance] in RESET_SYNC_MODULES and clean:
                rows.append((name, pin, "synchronizer input", described, True))
                continue

            if source is None:
                kind = "undriven"
            elif source[0] == "port":
                kind = "other port"
            elif netlist.kind(source[1])["sequential"]:
                kind = "flop output"
            elif all(kind == "port" and item in RESET_PORTS for kind, item in sources):
                kind = "reset ports combined"
            else:
                kind = "logic"
            rows.append((name, pin, kind, f"{source_text(netlist, source)} ({described})", False))
    return rows


def reset_class(netlist, syncs, name):
    """How rst_n can reach a register: never, through a synchronizer on
    clock edges, or asynchronously."""
    sources = set()
    for pin, bit in async_pins(netlist, name):
        _, source, _ = netlist.pass_back(bit)
        sources.add(source)
    if not sources:
        return "unreset"
    if syncs.instance_of(name) is not None:
        return "synchronizer"
    if all(source is not None and source[0] == "port" and source[1] == "por_n" for source in sources):
        return "por_n"
    if all(source is not None and source[0] == "cell" and sampled_by_por(netlist, syncs, source[1])
           for source in sources):
        return "sampled"
    return "asynchronous"


def sampled_by_por(netlist, syncs, cell_name):
    """The last flop of a synchronizer that samples its reset request and is
    itself cleared by por_n alone, so rst_n reaches its output only on clock
    edges."""
    path = syncs.reset_output(cell_name)
    if path is None or syncs.module_of[path] not in SAMPLED_MODULES:
        return False
    for _, stage in syncs.stages[path]:
        for pin, bit in async_pins(netlist, stage):
            _, source, _ = netlist.pass_back(bit)
            if source is None or source[0] != "port" or source[1] != "por_n":
                return False
    return True


def check_por_inputs(netlist, syncs):
    """The inputs of every register reset by por_n alone."""
    rows = []
    classes = {}
    for name in netlist.cells:
        kind = netlist.kind(name)
        if not kind["sequential"] or syncs.instance_of(name) is not None:
            continue
        if reset_class(netlist, syncs, name) != "por_n":
            continue
        for pin in kind["inputs"]:
            if pin in kind["async"] or pin in kind["clock"]:
                continue
            for source_kind, item in netlist.cone(netlist.pin_bit(name, pin)):
                if source_kind == "port":
                    good = item not in RESET_PORTS
                    rows.append((name, pin, "port", item, good))
                    continue
                if source_kind == "undriven":
                    rows.append((name, pin, "undriven", str(item), False))
                    continue
                if item not in classes:
                    classes[item] = reset_class(netlist, syncs, item)
                rows.append((name, pin, classes[item], item, classes[item] != "asynchronous"))
    return rows


# ----------------------------------------------------------------------------
# Waivers and report
# ----------------------------------------------------------------------------


def read_waivers(path):
    """Lines of register name pattern, kind and reason, separated by tabs."""
    waivers = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("\t") if field.strip()]
        if len(fields) != 3:
            sys.exit(f"check_resets: {path}:{number}: expected pattern, kind and reason")
        waivers.append({"pattern": fields[0], "kind": fields[1], "reason": fields[2], "used": 0})
    return waivers


def waive(rows, waivers):
    result = []
    for row in rows:
        name, pin, kind, source, good = row
        if not good:
            for waiver in waivers:
                if waiver["kind"] == kind and fnmatch.fnmatchcase(name, waiver["pattern"]):
                    waiver["used"] += 1
                    row = (name, pin, f"waived {kind}", source, True)
                    break
        result.append(row)
    return result


def report(handle, title, rows, what):
    bad = [row for row in rows if not row[4]]
    handle.write(f"== {title}\n")
    good_kinds = Counter(row[2] for row in rows if row[4])
    bad_kinds = Counter(row[2] for row in bad)
    handle.write(f"{what}: {len(rows)}, allowed {len(rows) - len(bad)}, refused {len(bad)}\n")
    for kind, count in sorted(good_kinds.items()):
        handle.write(f"  allowed  {kind:32s} {count}\n")
    for kind, count in sorted(bad_kinds.items()):
        handle.write(f"  refused  {kind:32s} {count}\n")
    for name, pin, kind, source, _ in sorted(bad):
        handle.write(f"refused {name}/{pin} {kind}: {source}\n")
    return len(bad)


def main():
    parser = argparse.ArgumentParser(description="Reset structure query on a netlist")
    parser.add_argument("--netlist", required=True, help="netlist as JSON, one module per cell type")
    parser.add_argument("--instances", required=True, help="listing of module$top.path names")
    parser.add_argument("--top", default="jlb_top")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--waivers", help="file of waived register patterns")
    parser.add_argument("--report", required=True)
    arguments = parser.parse_args()

    library = read_liberty(arguments.liberty)
    netlist = Netlist(arguments.netlist, arguments.top, library)
    instances = read_instances(arguments.instances, arguments.top)
    if not any(instances.get(module) for module in RESET_SYNC_MODULES):
        sys.exit("check_resets: no reset synchronizer in the instance listing")
    syncs = Synchronizers(netlist, instances)
    # Synthesis may merge a synchronizer into an equal one, or drop one that
    # drives nothing, so one without flops of its own is only listed
    missing = sorted(path for path in syncs.module_of if path not in syncs.stages)

    async_rows = check_async(netlist, syncs)
    por_rows = check_por_inputs(netlist, syncs)
    if not async_rows or not por_rows:
        sys.exit("check_resets: no reset pin or no por_n register found")

    waivers = read_waivers(arguments.waivers) if arguments.waivers else []
    async_rows = waive(async_rows, waivers)
    por_rows = waive(por_rows, waivers)

    with open(arguments.report, "w") as handle:
        for path in missing:
            handle.write(f"note: no flops of their own in {syncs.module_of[path]} {path}\n")
        refused = report(handle, "Asynchronous reset and set pins", async_rows, "pins")
        refused += report(handle, "Inputs of registers reset by por_n alone", por_rows, "sources")
        for waiver in waivers:
            handle.write(f"waiver {waiver['pattern']} ({waiver['kind']}): {waiver['used']} used\n")
            if waiver["used"] == 0:
                handle.write("refused waiver that matches nothing\n")
                refused += 1
    print(Path(arguments.report).read_text(), end="")
    if refused:
        print(f"check_resets: FAIL, {refused} refused")
        return 1
    print("check_resets: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
