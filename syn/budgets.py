#!/usr/bin/env python3
"""Checks the port budgets of syn/orfs/budgets.tsv on every net of stn_top."""
import collections
import fnmatch
import json
import re
import sys

GATE_CELL = "sg13g2_lgcp_1"
TOP = "stn_top"
CONSTANTS = ("hold", "gate_max", "gate_min", "glue_max", "glue_setup")


def fail(message):
    sys.exit(f"budgets: {message}")


class Table:
    def __init__(self, path):
        self.path = path
        self.constants, self.rows, self.gated = {}, [], set()
        with open(path) as table:
            for number, line in enumerate(table, 1):
                words = line.split("#", 1)[0].split()
                if not words:
                    continue
                kind = words[0]
                if kind == "const" and len(words) == 3:
                    self.constants[words[1]] = float(words[2])
                elif kind in ("max", "min") and len(words) == 4:
                    self.rows.append((kind, words[1], words[2], float(words[3])))
                elif kind == "gated" and len(words) == 2:
                    self.gated.add(words[1])
                else:
                    fail(f"{path}:{number}: cannot read {line.strip()!r}")
        for name in CONSTANTS:
            if name not in self.constants:
                fail(f"{path}: no constant {name}")

    def budget(self, kind, unit, port, index=0):
        # The last matching row holds. A row may name a bit range, port[low:high].
        value = None
        for row_kind, unit_glob, port_glob, fraction in self.rows:
            bits = re.fullmatch(r"(.+)\[(\d+):(\d+)\]", port_glob)
            if bits:
                port_glob = bits.group(1)
                if not int(bits.group(2)) <= index <= int(bits.group(3)):
                    continue
            if row_kind == kind and fnmatch.fnmatchcase(unit, unit_glob) and fnmatch.fnmatchcase(port, port_glob):
                value = fraction
        if value is None:
            fail(f"no {kind} budget for {unit}.{port}[{index}]")
        return value


def unit_of(cell_type):
    return cell_type.split("$", 1)[0]


class Netlist:
    """The top level with its units as black boxes, bit by bit."""

    def __init__(self, path):
        modules = json.load(open(path))["modules"]
        top = modules[TOP]
        self.cells = {name: cell for name, cell in top["cells"].items() if cell["type"] != "$scopeinfo"}
        self.directions = {}
        for name, cell in self.cells.items():
            if cell.get("port_directions"):
                self.directions[name] = cell["port_directions"]
            elif cell["type"] in modules:
                ports = modules[cell["type"]]["ports"]
                self.directions[name] = {port: value["direction"] for port, value in ports.items()}
            else:
                fail(f"no port directions for cell type {cell['type']}")

        self.drivers, self.loads = {}, collections.defaultdict(list)
        for port, value in top["ports"].items():
            for index, bit in enumerate(value["bits"]):
                if not isinstance(bit, int):
                    continue
                if value["direction"] == "input":
                    self.drivers[bit] = (TOP, port, index)
                else:
                    self.loads[bit].append((TOP, port, index))
        for name, cell in self.cells.items():
            for port, bits in cell["connections"].items():
                for index, bit in enumerate(bits):
                    if not isinstance(bit, int):
                        continue
                    if self.directions[name][port] == "output":
                        self.drivers[bit] = (name, port, index)
                    else:
                        self.loads[bit].append((name, port, index))

    def kind(self, name):
        if name == TOP:
            return "port"
        cell_type = self.cells[name]["type"]
        if cell_type == GATE_CELL:
            return "gate"
        if cell_type.startswith("stn_"):
            return "unit"
        if cell_type.startswith("$_") and "FF" in cell_type:
            return "flop"
        if cell_type.startswith("$_"):
            return "logic"
        fail(f"unexpected top-level cell {name} of type {cell_type}")

    def unit(self, name):
        return unit_of(self.cells[name]["type"])

    def gated_units(self):
        gated = set()
        for name, cell in self.cells.items():
            if self.kind(name) != "gate":
                continue
            for bit in cell["connections"]["GCLK"]:
                for load, port, _ in self.loads[bit]:
                    if self.kind(load) != "unit" or port != "i_clk":
                        fail(f"clock gate {name} drives {load}.{port}")
                    gated.add(self.unit(load))
        return gated

    def endpoints(self, bit, depth=0, seen=()):
        # Walk through top-level logic, counting its cells
        for name, port, index in self.loads.get(bit, ()):
            if self.kind(name) != "logic":
                yield name, port, index, depth
                continue
            if name in seen:
                fail(f"combinational loop through {name}")
            for out_port, out_bits in self.cells[name]["connections"].items():
                if self.directions[name][out_port] == "output":
                    for out_bit in out_bits:
                        yield from self.endpoints(out_bit, depth + 1, seen + (name,))

    def paths(self):
        """Every start bit to every end bit it reaches, with the top-level cells between."""
        for bit, (name, port, index) in self.drivers.items():
            if name != TOP and self.kind(name) in ("logic", "gate"):
                continue
            for end_name, end_port, end_index, depth in self.endpoints(bit):
                if end_port in ("i_clk", "C", "CLK"):
                    continue
                yield (name, port, index), (end_name, end_port, end_index), depth

    def label(self, name, port):
        if name == TOP:
            return f"{TOP}.{port}"
        if self.kind(name) == "unit":
            return f"{name.split('.')[-1]}.{port}"
        return f"{self.cells[name]['type']}.{port}"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: budgets.py NETLIST_JSON BUDGET_TABLE")
    netlist = Netlist(sys.argv[1])
    table = Table(sys.argv[2])
    constants = table.constants

    gated = netlist.gated_units()
    if gated != table.gated:
        fail(f"gated units are {sorted(gated)}, the table names {sorted(table.gated)}")

    # ARRIVALS
    # Every value is a fraction of the period after the clock edge at the
    # ungated unit clock pins. A gated unit converts its own budgets by the
    # insertion delay of its gate, so the nets are checked in one frame.
    def launch(name, port, index):
        node = netlist.kind(name)
        if node == "port":
            return table.budget("max", TOP, port, index), table.budget("min", TOP, port, index)
        if node == "unit":
            return table.budget("max", netlist.unit(name), port, index), constants["hold"]
        return constants["glue_max"], 0.0

    def capture(name, port, index):
        node = netlist.kind(name)
        if node == "port":
            return table.budget("max", TOP, port, index), table.budget("min", TOP, port, index)
        if node == "unit":
            unit = netlist.unit(name)
            return table.budget("max", unit, port, index), table.budget("min", unit, port, index)
        return 1.0 - constants["glue_setup"], 0.0

    checked, failures = 0, collections.OrderedDict()
    for (name, port, index), (end_name, end_port, end_index), depth in netlist.paths():
        late, early = launch(name, port, index)
        required, assumed = capture(end_name, end_port, end_index)
        arrival = late + depth * constants["glue_max"]
        checked += 1
        key = (netlist.label(name, port), netlist.label(end_name, end_port))
        if arrival > required + 1e-9:
            failures.setdefault(key + ("setup",), f"arrives at {arrival:.3f}, budget {required:.3f}")
        if early < assumed - 1e-9:
            failures.setdefault(key + ("hold",), f"holds {early:.3f}, receiver assumes {assumed:.3f}")
    if checked == 0:
        fail("no net between units was checked")

    print(f"budgets: {checked} net bits checked, gated units {' '.join(sorted(gated))}, "
          f"gate insertion {constants['gate_min']:.3f} to {constants['gate_max']:.3f} of the period")
    for (start, end, check), text in failures.items():
        print(f"  {check} {start} -> {end}: {text}")
    if failures:
        fail(f"{len(failures)} port pairs over their budget, FAIL")
    print("budgets: every net meets its budget")


if __name__ == "__main__":
    main()
