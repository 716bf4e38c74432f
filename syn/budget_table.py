#!/usr/bin/env python3
import collections
import math
import re
import sys
from pathlib import Path

from budgets import PERIOD, TOP, Netlist, Table, fail

MARKER = "# UNIT PORTS, written by make budget-table"


def port_bit(name):
    match = re.fullmatch(r"(.+)\[(\d+)\]", name)
    return (match.group(1), int(match.group(2))) if match else (name, 0)


def read_delays(folder, units):
    # Worst delay in ns of each port path, bit by bit, from an ideal clock and zero port delays
    to_output, through, from_input, to_macro = {}, {}, {}, {}
    for unit in units:
        path = Path(folder) / f"delays_{unit}.txt"
        if not path.is_file():
            fail(f"missing port-path delays {path}")
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) != 4 or words[0] not in ("ro", "io", "ir", "im"):
                fail(f"{path}: cannot read {line!r}")
            kind, delay = words[0], float(words[1])
            start, end = port_bit(words[2]), port_bit(words[3])
            if kind == "ro":
                key, store = (unit,) + end, to_output
            elif kind == "io":
                key, store = (unit,) + start + end, through
            elif kind == "ir":
                key, store = (unit,) + start, from_input
            else:
                key, store = (unit,) + start, to_macro
            store[key] = max(store.get(key, 0.0), delay)
    return to_output, through, from_input, to_macro


def ranges(indexes):
    # Runs of consecutive bits
    runs, ordered = [], sorted(indexes)
    start = previous = ordered[0]
    for index in ordered[1:]:
        if index != previous + 1:
            runs.append((start, previous))
            start = index
        previous = index
    runs.append((start, previous))
    return runs


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: budget_table.py NETLIST_JSON BUDGET_TABLE DELAY_FOLDER")
    netlist = Netlist(sys.argv[1])
    table_path = Path(sys.argv[2])
    text = table_path.read_text()
    if MARKER not in text:
        fail(f"{table_path} has no line {MARKER!r}")
    table = Table(table_path)
    constants = table.constants
    margin = constants["port_margin_ns"] / PERIOD
    through_margin = margin + constants["through_hold_ns"] / PERIOD
    output_margin = margin + constants["output_hold_ns"] / PERIOD
    hop = constants["hop"]
    glue = constants["glue_max"]
    gated = netlist.gated_units()
    units = sorted({netlist.unit(name) for name in netlist.cells if netlist.kind(name) == "unit"})
    to_output, through, from_input, to_macro = read_delays(sys.argv[3], units)
    macro_hold = constants["macro_hold_ns"] / PERIOD

    # PORT GROUPS
    # An output is one group. The bits of an input are grouped by the ports
    # that drive them, so a bus fed by several units gets a row per source.
    def node_of(name, port):
        if name == TOP:
            return (TOP, port)
        if netlist.kind(name) == "unit":
            return (netlist.unit(name), port)
        return ("flop", port)

    sources = collections.defaultdict(set)
    nets = []
    for (name, port, index), (end_name, end_port, end_index), depth in netlist.paths():
        start, end = node_of(name, port), node_of(end_name, end_port)
        sources[end + (end_index,)].add(start)
        nets.append((start, index, end, end_index, depth))

    def group(unit, port, index):
        if port.startswith("o_") or unit in (TOP, "flop"):
            return (unit, port, ())
        return (unit, port, tuple(sorted(sources.get((unit, port, index), ()))))

    bits = collections.defaultdict(set)
    receivers, drivers = collections.defaultdict(set), collections.defaultdict(set)
    for start, index, end, end_index, depth in nets:
        driver, receiver = group(*start, index), group(*end, end_index)
        bits[driver].add(index)
        bits[receiver].add(end_index)
        receivers[driver].add((receiver, depth))
        drivers[receiver].add((driver, depth))

    through_edges = collections.defaultdict(float)
    for (unit, in_port, in_index, out_port, out_index), delay in through.items():
        key = (group(unit, in_port, in_index), group(unit, out_port, out_index))
        through_edges[key] = max(through_edges[key], delay)
    outputs_of, inputs_of = collections.defaultdict(list), collections.defaultdict(list)
    for (source, end), delay in through_edges.items():
        outputs_of[source].append((end, delay))
        inputs_of[end].append((source, delay))

    def worst(store, node):
        unit, port, _ = node
        return max((store[(unit, port, index)] for index in bits[node] if (unit, port, index) in store), default=None)

    def fixed(node):
        unit, port, linked = node
        if unit in (TOP, "flop") or port == "i_rst_n":
            return True
        neighbours = receivers[node] if port.startswith("o_") else drivers[node]
        return any(other[0] == TOP for other, _ in neighbours)

    def row(node):
        unit, port, _ = node
        return table.budget("max", unit, port, min(bits[node]))

    # A gated unit's clock pin lies from gate_min to gate_max after the ungated
    # ones: its outputs may settle gate_max later, its inputs be captured
    # gate_min earlier, and a path through it loses the spread of the two
    def late_pin(unit):
        return constants["gate_max"] if unit in gated else 0.0

    def early_pin(unit):
        return constants["gate_min"] if unit in gated else 0.0

    # EARLIEST AND LATEST ARRIVALS
    early, late = {}, {}

    def earliest(node):
        if node not in early:
            unit, port, _ = node
            if unit == "flop":
                value = glue
            elif fixed(node):
                value = row(node)
            elif port.startswith("o_"):
                delay = worst(to_output, node)
                value = 0.0 if delay is None else delay / PERIOD + output_margin + late_pin(unit)
                for source, delay in inputs_of[node]:
                    value = max(value, earliest(source) + delay / PERIOD + through_margin + late_pin(unit) - early_pin(unit))
            else:
                value = max((earliest(source) + depth * glue for source, depth in drivers[node]), default=0.0) + hop
            early[node] = value
        return early[node]

    def latest(node):
        if node not in late:
            unit, port, _ = node
            if unit == "flop":
                value = 1.0 - constants["glue_setup"]
            elif fixed(node):
                value = row(node)
            elif port.startswith("o_"):
                value = min((latest(end) - hop - depth * glue for end, depth in receivers[node]), default=1.0)
            else:
                delay = worst(from_input, node)
                value = 1.0 if delay is None else 1.0 - delay / PERIOD - margin + early_pin(unit)
                delay = worst(to_macro, node)
                if delay is not None:
                    value = min(value, 1.0 - delay / PERIOD - macro_hold - margin + early_pin(unit))
                for end, delay in outputs_of[node]:
                    value = min(value, latest(end) - delay / PERIOD - through_margin - late_pin(unit) + early_pin(unit))
            late[node] = value
        return late[node]

    # Each free group takes the middle of its window, which keeps every net
    # and every path through a unit in order
    rows, short = {}, []
    for node in sorted(set(receivers) | set(drivers)):
        if fixed(node):
            continue
        low, high = earliest(node), latest(node)
        if high < low:
            short.append(f"{node[0]}.{node[1]}: earliest {low:.3f}, latest {high:.3f}")
        rows[node] = math.ceil((low + high) / 2 * 1000 - 1e-6) / 1000
    if short:
        fail("no budget fits these ports:\n  " + "\n  ".join(short))

    groups_of = collections.defaultdict(list)
    for node in rows:
        groups_of[node[:2]].append(node)
    lines = [MARKER]
    for unit, port in sorted(groups_of):
        nodes = groups_of[(unit, port)]
        if len(nodes) == 1:
            lines.append(f"max {unit:10s} {port:28s} {rows[nodes[0]]:.3f}")
            continue
        for node in sorted(nodes, key=lambda node: min(bits[node])):
            for low, high in ranges(bits[node]):
                lines.append(f"max {unit:10s} {f'{port}[{low}:{high}]':28s} {rows[node]:.3f}")
    table_path.write_text(text[:text.index(MARKER)] + "\n".join(lines) + "\n")
    print(f"budget-table: {len(lines) - 1} unit port rows written to {table_path}")


if __name__ == "__main__":
    main()
