#!/usr/bin/env python3

import argparse
import fnmatch
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

TARGET = 90.0
KINDS = ("line", "branch")
ARMS = ("block", "case", "if", "else", "elsif", "cond_then", "cond_else")


# A statement block counts as a line, and an outcome of an if, case or ?: as a branch
def kinds(arm):
    return [kind for kind, skip in (("line", ("cond_then", "cond_else")), ("branch", ("block",)))
            if arm not in skip]
NAME = re.compile(r"[A-Za-z0-9_]+")

problems = []


def fail(message):
    problems.append(message)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_fields(path):
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if text:
            yield number, text.split(None, 1)


# COVERAGE DATA
# A point is keyed by its source position, so instances, parameter sets and testbenches add up
def read_points(path):
    points = defaultdict(int)
    spans = {}
    lines = Path(path).read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        fail(f"{path}: not a Verilator coverage file")
        return points
    for number, text in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '\x01(.*)' (\d+)", text)
        items = [item.split("\x02", 1) for item in match.group(1).split("\x01")] if match else []
        fields = dict(item for item in items if len(item) == 2)
        if (not match or len(fields) != len(items) or not {"f", "l", "n", "t", "o"} <= fields.keys()
                or fields["t"] not in KINDS or fields["o"] not in ARMS or not fields["l"].isdigit()):
            fail(f"{path}:{number}: unparsed line")
            continue
        key = (fields["f"], int(fields["l"]), fields["n"], fields["t"], fields["o"])
        points[key] += int(match.group(2))
        spans[key] = set()
        for part in filter(None, fields.get("S", "").split(",")):
            first, _, last = part.partition("-")
            spans[key] |= set(range(int(first), int(last or first) + 1))
    return points, spans


# EXCLUSIONS
# Lines between `ifndef SYNTHESIS and its `else or `endif
def simulation_only_lines(source):
    lines = set()
    stack = []
    for number, text in enumerate(source, 1):
        words = text.split()
        directive = words[0] if words else ""
        if directive in ("`ifdef", "`ifndef"):
            stack.append(directive == "`ifndef" and words[1:2] == ["SYNTHESIS"])
        elif directive in ("`else", "`elsif") and stack:
            stack[-1] = False
        elif directive == "`endif" and stack:
            stack.pop()
        elif any(stack):
            lines.add(number)
    return lines


def chosen_lines(where, source):
    if where == "sim-only":
        return simulation_only_lines(source)
    if where == "returns":
        return {number for number, line in enumerate(source, 1) if re.search(r"\breturn\b", line)}
    if re.fullmatch(r"\d+(-\d+)?", where):
        first, _, last = where.partition("-")
        return set(range(int(first), int(last or first) + 1))
    if len(where) > 2 and where[0] == where[-1] == "/":
        regex = re.compile(where[1:-1])
        return {number for number, line in enumerate(source, 1) if regex.search(line)}
    return None


# A rule is: file pattern, lines (optionally :arm), reason
def read_exclusions(path, points, spans):
    files = sorted({key[0] for key in points})
    excluded = {}
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(/.+?/|[^\s:]+)(?::(\w+))?\s+(.+)", text)
        if not match or (match.group(3) and match.group(3) not in ARMS):
            fail(f"{path}:{number}: expected a file, the lines and a reason")
            continue
        pattern, where, arm = match.group(1, 2, 3)
        rule = {"text": text, "points": 0, "hit": 0}
        rules.append(rule)
        for name in (name for name in files if fnmatch.fnmatch(name, pattern)):
            chosen = chosen_lines(where, Path(name).read_text().splitlines())
            if chosen is None:
                fail(f"{path}:{number}: cannot read the lines {where}")
                break
            for key, count in points.items():
                # A statement arm is chosen by a return anywhere in its span
                if where == "returns":
                    lines = spans[key] if key[4] in ("if", "else", "elsif", "case") else set()
                else:
                    lines = {key[1]}
                if key[0] == name and lines & chosen and (not arm or key[4] == arm) and key not in excluded:
                    excluded[key] = rule
                    rule["points"] += 1
                    rule["hit"] += count > 0
        if rule["points"] == 0:
            fail(f"{path}:{number}: matches no coverage point")
        # Numbered and matched lines are claimed unreachable, so a hit contradicts the rule
        if where != "sim-only" and rule["hit"]:
            fail(f"{path}:{number}: {rule['hit']} of its points were hit")
    for name in files:
        if all(key in excluded for key in points if key[0] == name):
            fail(f"{path}: every point of {name} is excluded")
    return excluded, rules


# COVER POINTS
def cover_points(args, out):
    tests = {fields[0] for _, fields in read_fields(args.regression)}
    required = {}
    for number, fields in read_fields(args.points):
        hitters = fields[1].replace(",", " ").split() if len(fields) > 1 else []
        if not NAME.fullmatch(fields[0]) or not hitters or not set(hitters) <= tests:
            fail(f"{args.points}:{number}: expected a cover point and the regression tests that hit it")
            continue
        required[fields[0]] = hitters
    if not required:
        fail(f"{args.points}: no cover point")

    known = {}
    for number, text in enumerate(Path(args.known).read_text().splitlines(), 1):
        fields = text.split(None, 2)
        if fields[:1] == ["cover"]:
            if len(fields) < 3 or not NAME.fullmatch(fields[1]):
                fail(f"{args.known}:{number}: expected cover <name> <reason>")
                continue
            known[fields[1]] = fields[2]

    hits = {}
    for number, text in enumerate(Path(args.cover).read_text().splitlines(), 1):
        fields = text.split()
        if len(fields) != 2 or not NAME.fullmatch(fields[0]) or not fields[1].isdigit():
            fail(f"{args.cover}:{number}: unparsed line")
            continue
        hits[fields[0]] = int(fields[1])

    print(f"\nRequired cover points ({args.points}, hits in {args.cover})", file=out)
    missed = listed = 0
    for name in sorted(required):
        count = hits.get(name, 0)
        note = ""
        if count == 0 and name in known:
            note = "known issue: " + known[name]
            listed += 1
        elif count == 0:
            note = "MISSED, expected from " + " ".join(required[name])
            missed += 1
            fail(f"cover point {name} has no hit")
        elif name in known:
            note = "hit, its known-issue entry can go"
        print(f"  {name:<30} {count:>7}  {note}", file=out)
    for name in sorted(set(known) - set(required)):
        print(f"  {name:<30} listed as a known issue, not required", file=out)
    print(f"{len(required)} required, {len(required) - missed - listed} hit, {missed} missed, "
          f"{listed} missed as known issues", file=out)
    extra = sorted(set(hits) - set(required))
    print("Counted, not required: " + " ".join(f"{name} {hits[name]}" for name in extra), file=out)


def main():
    parser = argparse.ArgumentParser()
    for option in ("data", "exclusions", "unit-notes", "cover", "points", "known", "regression",
                   "report", "missed"):
        parser.add_argument("--" + option, required=True)
    args = parser.parse_args()
    for name in (args.data, args.exclusions, args.unit_notes, args.cover, args.points, args.known,
                 args.regression):
        if not Path(name).is_file():
            print(f"coverage: {name} is missing")
            return 1

    points, spans = read_points(args.data)
    outside = sorted({key[0] for key in points if not key[0].startswith("rtl/")})
    points = {key: count for key, count in points.items() if key[0].startswith("rtl/")}
    if not points:
        fail(f"{args.data}: no point in rtl/")
    if outside:
        fail("points outside rtl/: " + " ".join(outside))
    excluded, rules = read_exclusions(args.exclusions, points, spans)
    notes = {}
    for number, fields in read_fields(args.unit_notes):
        if len(fields) < 2:
            fail(f"{args.unit_notes}:{number}: expected <unit> <reason>")
            continue
        notes[fields[0]] = fields[1]

    # PER UNIT
    table = defaultdict(lambda: {kind: [0, 0, 0] for kind in KINDS})
    verilator = {kind: [0, 0] for kind in KINDS}
    missed = Counter()
    for key, count in points.items():
        for kind in kinds(key[4]):
            cell = table[key[0].split("/")[1]][kind]
            if key in excluded:
                cell[2] += 1
            else:
                cell[0] += count > 0
                cell[1] += 1
        if key not in excluded:
            missed[key[0]] += count == 0
            verilator[key[3]][0] += count > 0
            verilator[key[3]][1] += 1
    table["total"] = {kind: [sum(table[unit][kind][i] for unit in list(table)) for i in range(3)]
                      for kind in KINDS}

    with open(args.report, "w") as out:
        print("Line and branch coverage of rtl/ (hit / counted, excluded)", file=out)
        print(f"{'unit':<8} {'lines':>15} {'%':>6} {'excl':>5}   {'branches':>15} {'%':>6} {'excl':>5}",
              file=out)
        below = []
        for unit in sorted(table, key=lambda unit: (unit == "total", unit)):
            row = f"{unit:<8}"
            for kind in KINDS:
                hit, total, skip = table[unit][kind]
                row += f" {f'{hit} / {total}':>15} {percent(hit, total):>6.1f} {skip:>5}  "
                if percent(hit, total) < TARGET and unit != "total":
                    below.append(unit)
                elif percent(hit, total) < TARGET:
                    fail(f"total {kind} coverage {percent(hit, total):.1f}% is below {TARGET:.0f}%")
            print(row.rstrip(), file=out)
        print("Verilator's own kinds, without exclusions: " + ", ".join(
            f"{kind} {hit} / {total}" for kind, (hit, total) in verilator.items()), file=out)

        print(f"\nUnits below {TARGET:.0f}% of lines or branches", file=out)
        for unit in sorted(set(below)):
            if unit not in notes:
                fail(f"unit {unit} is below {TARGET:.0f}% with no reason in {args.unit_notes}")
            print(f"  {unit}: {notes.get(unit, 'no reason given')}", file=out)
        if not below:
            print("  none", file=out)
        for unit in sorted(set(notes) - set(below)):
            print(f"  {unit} is at {TARGET:.0f}% or above, its note can go", file=out)

        print("\nMissed points per file (all in the missed list)", file=out)
        for name in sorted(name for name in missed if missed[name]):
            print(f"  {name:<40} {missed[name]:>4}", file=out)

        print("\nExclusions (points, hit)", file=out)
        for rule in rules:
            print(f"  {rule['points']:>4} {rule['hit']:>4}  {rule['text']}", file=out)

        cover_points(args, out)

        print("\nFAILED" if problems else "\nPASSED", file=out)
        for problem in problems:
            print("  " + problem, file=out)

    with open(args.missed, "w") as out:
        for key in sorted(key for key in points if points[key] == 0 and key not in excluded):
            print(f"{key[0]}:{key[1]} {key[3]} {key[4]}", file=out)

    print(Path(args.report).read_text(), end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
