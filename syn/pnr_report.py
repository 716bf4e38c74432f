#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")


def fail(message):
    sys.exit(f"pnr_report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def corner_report(text):
    patterns = {
        "corner": r"(\w+) corner: setup slack (-?\d+\.\d+) ns, hold slack (-?\d+\.\d+) ns",
        "loop": r"(forward|backward) ACS loop: setup slack (-?\d+\.\d+|none) ns at the slow corner",
        "unrouted": r"unrouted signal nets (\d+)",
        "drc": r"router DRC violations (\d+)",
        "slew": r"max slew violations (\d+)",
        "cap": r"max capacitance violations (\d+)",
        "title": r"\S+ after routing, parasitics from 6_final\.spef",
    }
    found = {"corner": {}, "loop": {}}
    for line in text.splitlines():
        for name, pattern in patterns.items():
            match = re.fullmatch(pattern, line.strip())
            if match:
                break
        else:
            fail(f"cannot parse corner report line: {line!r}")
        if name in ("corner", "loop"):
            found[name][match.group(1)] = match.groups()[1:]
        elif name != "title":
            found[name] = int(match.group(1))
    for corner in CORNERS:
        if corner not in found["corner"]:
            fail(f"no {corner} corner line in the corner report")
    for name in ("unrouted", "drc", "slew", "cap"):
        if name not in found:
            fail(f"no {name} line in the corner report")
    return found


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py FLOW_FOLDER UNIT")
    flow, unit = Path(sys.argv[1]), sys.argv[2]
    reports = flow / "reports" / "ihp-sg13g2" / unit / "base"
    logs = flow / "logs" / "ihp-sg13g2" / unit / "base"

    corners = corner_report(read(reports / "corners.txt"))
    drc = len(re.findall(r"^violation type", read(reports / "5_route_drc.rpt"), re.M))
    if drc != corners["drc"]:
        fail(f"5_route_drc.rpt has {drc} violations, the corner report {corners['drc']}")

    try:
        metrics = json.loads(read(logs / "6_report.json"))
    except json.JSONDecodeError as error:
        fail(f"6_report.json: {error}")
    keys = ("count__stdcell", "area__stdcell", "count__macros", "area__macros", "utilization")
    values = {}
    for key in keys:
        name = f"finish__design__instance__{key}"
        if not isinstance(metrics.get(name), (int, float)):
            fail(f"no number {name} in 6_report.json")
        values[key] = metrics[name]

    setup = [corners["corner"][c][0] for c in CORNERS]
    hold = [corners["corner"][c][1] for c in CORNERS]
    row = [unit, *setup, *hold, corners["unrouted"], drc, corners["slew"], corners["cap"],
           values["count__stdcell"], values["count__macros"],
           f"{values['area__stdcell'] / 1e6:.3f}", f"{values['area__macros'] / 1e6:.3f}",
           f"{100 * values['utilization']:.0f}%"]
    print("| unit | setup slow | setup fast | hold slow | hold fast | unrouted | DRC "
          "| slew | cap | cells | macros | cell mm2 | macro mm2 | util |")
    print("| " + " | ".join(str(value) for value in row) + " |")

    slacks = [float(value) for value in setup + hold]
    faults = []
    if min(slacks) < 0:
        faults.append("negative slack")
    if corners["unrouted"]:
        faults.append(f"{corners['unrouted']} unrouted nets")
    if drc:
        faults.append(f"{drc} router violations")
    if corners["slew"]:
        faults.append(f"{corners['slew']} maximum-slew violations")
    if corners["cap"]:
        faults.append(f"{corners['cap']} maximum-capacitance violations")
    for name, values_loop in corners["loop"].items():
        print(f"{name} ACS loop setup slack at the slow corner: {values_loop[0]} ns")
    print(f"{unit}: {'FAIL, ' + ', '.join(faults) if faults else 'PASS'}")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
