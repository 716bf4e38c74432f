#!/usr/bin/env python3
import collections
import fnmatch
import json
import re
import sys

GATE_CELL = "sg13g2_lgcp_1"
TOP = "stn_top"
CONSTANTS = ("hold", "skew", "hop", "gate_max", "gate_min", "glue_max", "glue_setup", "through_min_ns")
PERIOD = 15.625
SEQUENTIAL = ("DFF", "DLATCH", "RM_IHPSG13_")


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


def through_paths(path, unit):
    """Input bit to output bit pairs of a flattened unit with no register between them."""
    module = json.load(open(path))["modules"].get(unit)
    if module is None:
        fail(f"{path} holds no module {unit}")
    input_bits = {}
    for port, value in module["ports"].items():
        if value["direction"] == "input" and port != "i_clk":
            for index, bit in enumerate(value["bits"]):
                if isinstance(bit, int):
                    input_bits[bit] = (port, index)

    fanin = collections.defaultdict(set)
    for cell in module["cells"].values():
        kind, connections = cell["type"], cell["connections"]
        if kind == "$mem_v2":
            # An asynchronous read port passes its address to its data
            params = cell["parameters"]
            abits, width = int(params["ABITS"], 2), int(params["WIDTH"], 2)
            clocked = params["RD_CLK_ENABLE"][::-1]
            for port in range(int(params["RD_PORTS"], 2)):
                if clocked[port] == "1":
                    continue
                address = connections["RD_ADDR"][port * abits:(port + 1) * abits]
                for bit in connections["RD_DATA"][port * width:(port + 1) * width]:
                    fanin[bit].update(address)
            continue
        if any(mark in kind for mark in SEQUENTIAL) or not kind.startswith("$_"):
            continue
        directions = cell["port_directions"]
        sources = [bit for port, bits in connections.items() if directions[port] == "input" for bit in bits]
        for port, bits in connections.items():
            if directions[port] == "output":
                for bit in bits:
                    fanin[bit].update(sources)

    cones = {}

    def cone(bit):
        # Depth first without recursion, because a cone can be thousands of cells deep
        stack = [(bit, False)]
        while stack:
            node, expanded = stack.pop()
            if node in cones:
                continue
            sources = [source for source in fanin.get(node, ()) if isinstance(source, int)]
            if not expanded:
                stack.append((node, True))
                stack.extend((source, False) for source in sources if source not in cones)
                continue
            result = {input_bits[node]} if node in input_bits else set()
            for source in sources:
                result |= cones.get(source, frozenset())
            cones[node] = frozenset(result)
        return cones[bit]

    pairs = set()
    for port, value in module["ports"].items():
        if value["direction"] != "output":
            continue
        for index, bit in enumerate(value["bits"]):
            if isinstance(bit, int):
                for source in cone(bit):
                    pairs.add(source + (port, index))
    return pairs


def check_clocks(netlist):
    # Every unit, gate and flop takes the block clock, a unit maybe through a gate
    problems = []
    clock = {bit for bit, (name, port, _) in netlist.drivers.items() if name == TOP and port == "i_clk"}
    for name, cell in netlist.cells.items():
        kind = netlist.kind(name)
        pins = {"unit": "i_clk", "gate": "CLK", "flop": "C"}.get(kind)
        if pins is None:
            continue
        for bit in cell["connections"][pins]:
            source = netlist.drivers.get(bit)
            direct = bit in clock
            gated = source is not None and netlist.kind(source[0]) == "gate" and kind == "unit"
            if not (direct or gated):
                problems.append(f"{netlist.label(name, pins)} is not on the block clock")
    return problems


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: budgets.py NETLIST_JSON BUDGET_TABLE UNIT_FOLDER")
    netlist = Netlist(sys.argv[1])
    table = Table(sys.argv[2])
    constants = table.constants

    gated = netlist.gated_units()
    if gated != table.gated:
        fail(f"gated units are {sorted(gated)}, the table names {sorted(table.gated)}")
    clock_problems = check_clocks(netlist)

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
        arrival = late + depth * constants["glue_max"] + constants["hop"]
        checked += 1
        key = (netlist.label(name, port), netlist.label(end_name, end_port))
        if arrival > required + 1e-9:
            failures.setdefault(key + ("setup",), f"arrives at {arrival:.3f} with the wiring, budget {required:.3f}")
        if early < assumed + constants["skew"] - 1e-9:
            failures.setdefault(key + ("hold",), f"holds {early:.3f}, receiver assumes {assumed:.3f} and the skew")
    if checked == 0:
        fail("no net between units was checked")

    # PATHS THROUGH UNITS
    # Each gets the time between its two rows, which its unit signs off
    folder = sys.argv[3]
    through_checked = 0
    for unit in sorted({netlist.unit(name) for name in netlist.cells if netlist.kind(name) == "unit"}):
        # A gated unit signs its port delays off against its own clock pin, which may be
        # anywhere from gate_min to gate_max, so a path through it loses that spread
        shift = constants["gate_max"] - constants["gate_min"] if unit in gated else 0.0
        for in_port, in_index, out_port, out_index in sorted(through_paths(f"{folder}/{unit}.json", unit)):
            window = (table.budget("max", unit, out_port, out_index) - table.budget("max", unit, in_port, in_index) - shift) * PERIOD
            through_checked += 1
            if window < constants["through_min_ns"] - 1e-6:
                failures.setdefault((f"{unit}.{in_port}", f"{unit}.{out_port}", "through"),
                                    f"{window:.3f} ns between the rows, at least {constants['through_min_ns']:.3f}")
    for problem in clock_problems:
        failures.setdefault((problem, "", "clock"), "")

    print(f"budgets: {checked} net bits and {through_checked} paths through units checked, "
          f"gated units {' '.join(sorted(gated))}, "
          f"gated clock pins {constants['gate_min']:.3f} to {constants['gate_max']:.3f} of the period from the ungated ones")
    for (start, end, check), text in failures.items():
        print(f"  {check} {start}" + (f" -> {end}: {text}" if end else ""))
    if failures:
        fail(f"{len(failures)} port pairs over their budget, FAIL")
    print("budgets: every net meets its budget")


if __name__ == "__main__":
    main()
