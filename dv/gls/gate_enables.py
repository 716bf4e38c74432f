#!/usr/bin/env python3
import re
import sys

NAME = r"(\\\S+|[A-Za-z_]\w*)"


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: gate_enables.py NETLIST TOP INSTANCE")
    netlist, top, instance = sys.argv[1:]
    children = {}
    module = None
    with open(netlist) as source:
        for line in source:
            match = re.match(rf"module\s+{NAME}\s*\(", line)
            if match:
                module = match.group(1)
                children[module] = []
                continue
            match = re.match(rf"\s+{NAME}\s+{NAME}\s*\($", line.rstrip())
            if match and module is not None:
                children[module].append(match.groups())
    if top not in children:
        sys.exit(f"gate_enables.py: no module {top} in {netlist}")

    # Escaped names end at a space, so each one keeps it in the path
    paths = []
    pending = [(top, [instance])]
    while pending:
        module, path = pending.pop()
        for kind, name in children[module]:
            step = path + [name + " " if name.startswith("\\") else name]
            if kind == "sg13g2_lgcp_1":
                paths.append(".".join(step) + ".GATE")
            elif kind in children:
                pending.append((kind, step))
    if not paths:
        sys.exit(f"gate_enables.py: no sg13g2_lgcp_1 below {top}")
    print(f"localparam GATES = {len(paths)};")
    print("wire [GATES-1:0] gate_enables = {")
    print(",\n".join(f"  {path}" for path in sorted(paths)))
    print("};")


if __name__ == "__main__":
    main()
