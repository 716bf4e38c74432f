#!/usr/bin/env python3
"""Checks the port budgets of syn/orfs/budgets.tsv on every net of stn_top."""
import collections
import fnmatch
import json
import sys

GATE_CELL = "sg13g2_lgcp_1"
TOP = "stn_top"


def fail(message):
    sys.exit(f"budgets: {message}")


def read_table(path):
    constants, rows, gated = {}, [], set()
    with open(path) as table:
        for number, line in enumerate(table, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            kind = words[0]
            if kind == "const" and len(words) == 3:
                constants[words[1]] = float(words[2])
            elif kind in ("max", "min") and len(words) == 4:
                rows.append((kind, words[1], words[2], float(words[3])))
            elif kind == "gated" and len(words) == 2:
                gated.add(words[1])
            else:
                fail(f"{path}:{number}: cannot read {line.strip()!r}")
    for name in ("hold", "gate_max", "gate_min", "glue_max", "glue_setup"):
        if name not in constants:
            fail(f"{path}: no constant {name}")
    return constants, rows, gated


def budget(rows, kind, unit, port):
    # The last matching row holds
    value = None
    for row_kind, unit_glob, port_glob, fraction in rows:
        if row_kind == kind and fnmatch.fnmatchcase(unit, unit_glob) and fnmatch.fnmatchcase(port, port_glob):
            value = fraction
    if value is None:
        fail(f"no {kind} budget for {unit}.{port}")
    return value


def unit_of(cell_type):
    return cell_type.split("$", 1)[0]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: budgets.py NETLIST_JSON BUDGET_TABLE")
    netlist = json.load(open(sys.argv[1]))
    constants, rows, gated_table = read_table(sys.argv[2])
    modules = netlist["modules"]
    top = modules[TOP]
    cells = top["cells"]

    def directions(cell):
        if cell.get("port_directions"):
            return cell["port_directions"]
        module = modules.get(cell["type"])
        if module is None:
            fail(f"no port directions for cell type {cell['type']}")
        return {port: value["direction"] for port, value in module["ports"].items()}

    # NETS
    drivers, loads = {}, collections.defaultdict(list)
    for port, value in top["ports"].items():
        for bit in value["bits"]:
            if isinstance(bit, int):
                (drivers.__setitem__(bit, (TOP, port)) if value["direction"] == "input"
                 else loads[bit].append((TOP, port)))
    cells = {name: cell for name, cell in cells.items() if cell["type"] != "$scopeinfo"}
    for name, cell in cells.items():
        port_dirs = directions(cell)
        for port, bits in cell["connections"].items():
            for bit in bits:
                if not isinstance(bit, int):
                    continue
                if port_dirs[port] == "output":
                    drivers[bit] = (name, port)
                else:
                    loads[bit].append((name, port))

    def kind(name):
        if name == TOP:
            return "port"
        cell_type = cells[name]["type"]
        if cell_type == GATE_CELL:
            return "gate"
        if cell_type.startswith("stn_"):
            return "unit"
        if cell_type.startswith("$_") and "FF" in cell_type:
            return "flop"
        if cell_type.startswith("$_"):
            return "logic"
        fail(f"unexpected top-level cell {name} of type {cell_type}")

    # GATED UNITS
    gated = set()
    for name, cell in cells.items():
        if kind(name) != "gate":
            continue
        for bit in cell["connections"]["GCLK"]:
            for load, port in loads[bit]:
                if kind(load) != "unit" or port != "i_clk":
                    fail(f"clock gate {name} drives {load}.{port}")
                gated.add(unit_of(cells[load]["type"]))
    if gated != gated_table:
        fail(f"gated units are {sorted(gated)}, the table names {sorted(gated_table)}")

    # ARRIVALS
    # Every value is a fraction of the period after the clock edge at the
    # ungated unit clock pins. A gated unit converts its own budgets by the
    # insertion delay of its gate, so the nets are checked in one frame.
    hold = constants["hold"]

    def launch(name, port):
        node = kind(name)
        if node == "port":
            return budget(rows, "max", TOP, port), budget(rows, "min", TOP, port)
        if node == "unit":
            unit = unit_of(cells[name]["type"])
            return budget(rows, "max", unit, port), hold
        if node == "flop":
            return constants["glue_max"], 0.0
        return None

    def capture(name, port):
        node = kind(name)
        if node == "port":
            return budget(rows, "max", TOP, port), budget(rows, "min", TOP, port)
        if node == "unit":
            if port == "i_clk":
                return None
            unit = unit_of(cells[name]["type"])
            return budget(rows, "max", unit, port), budget(rows, "min", unit, port)
        if node in ("flop", "gate"):
            if port in ("C", "CLK"):
                return None
            return 1.0 - constants["glue_setup"], 0.0
        return None

    def endpoints(bit, depth=0, seen=()):
        # Walk through top-level logic, counting its cells
        for name, port in loads.get(bit, ()):
            if kind(name) == "logic":
                if name in seen:
                    fail(f"combinational loop through {name}")
                for out_port, out_bits in cells[name]["connections"].items():
                    if directions(cells[name])[out_port] == "output":
                        for out_bit in out_bits:
                            yield from endpoints(out_bit, depth + 1, seen + (name,))
            else:
                yield name, port, depth

    def label(name, port):
        if name == TOP:
            return f"{TOP}.{port}"
        return f"{name.split('.')[-1] if kind(name) == 'unit' else cells[name]['type']}.{port}"

    checked, failures = 0, collections.OrderedDict()
    for bit, (name, port) in drivers.items():
        start = launch(name, port)
        if start is None:
            continue
        late, early = start
        for end_name, end_port, depth in endpoints(bit):
            end = capture(end_name, end_port)
            if end is None:
                continue
            required, assumed = end
            arrival = late + depth * constants["glue_max"]
            checked += 1
            key = (label(name, port), label(end_name, end_port))
            if arrival > required + 1e-9:
                failures.setdefault(key + ("setup",), f"arrives at {arrival:.3f}, budget {required:.3f}")
            if early < assumed - 1e-9:
                failures.setdefault(key + ("hold",), f"holds {early:.3f}, receiver assumes {assumed:.3f}")
    if checked == 0:
        fail("no net between units was checked")

    gate_max, gate_min = constants["gate_max"], constants["gate_min"]
    print(f"budgets: {checked} net bits checked, gated units {' '.join(sorted(gated))}, "
          f"gate insertion {gate_min:.3f} to {gate_max:.3f} of the period")
    for (start, end, check), text in failures.items():
        print(f"  {check} {start} -> {end}: {text}")
    if failures:
        fail(f"{len(failures)} port pairs over their budget, FAIL")
    print("budgets: every net meets its budget")


if __name__ == "__main__":
    main()
