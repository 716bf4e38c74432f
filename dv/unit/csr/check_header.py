#!/usr/bin/env python3
"""Check the C register header against the package and the interface note."""

import argparse
import os
import re
import subprocess
import sys
import tempfile


class CheckError(Exception):
    pass


# PACKAGE

def sv_number(text, names):
    text = text.strip()
    literal = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F_]+)", text)
    if literal:
        base = {"h": 16, "d": 10, "b": 2}[literal.group(2)]
        return int(literal.group(3).replace("_", ""), base)
    if re.fullmatch(r"[0-9_]+", text):
        return int(text.replace("_", ""))
    if re.fullmatch(r"[A-Za-z_]\w*", text) and text in names:
        return names[text]
    expr = re.sub(r"[A-Za-z_]\w*", lambda m: str(names[m.group(0)]) if m.group(0) in names
                  else m.group(0), text)
    if re.fullmatch(r"[0-9 +\-*/()]+", expr):
        return int(eval(expr.replace("/", "//"), {"__builtins__": {}}))
    return None


def parse_package(path):
    text = open(path, encoding="utf-8").read()
    text = re.sub(r"//.*", "", text)
    names = {}
    for match in re.finditer(r"localparam\s+[^=;]*?\b([A-Z][A-Z0-9_]*)\s*=\s*([^;]+);", text):
        value = sv_number(match.group(2), names)
        if value is not None:
            names[match.group(1)] = value
    enums = {}
    for match in re.finditer(r"typedef\s+enum\s+[^{]*\{([^}]*)\}\s*(\w+)\s*;", text):
        members = {}
        next_value = 0
        for item in match.group(1).split(","):
            item = item.strip()
            if not item:
                continue
            if "=" in item:
                member, value = (part.strip() for part in item.split("=", 1))
                next_value = sv_number(value, names)
            else:
                member = item
            members[member] = next_value
            next_value += 1
        enums[match.group(2)] = members
    return names, enums


# INTERFACE NOTE

def rst_tables(path):
    """Simple tables as lists of rows, each row a list of cell strings, header row first."""
    lines = open(path, encoding="utf-8").read().splitlines()
    tables = []
    i = 0
    while i < len(lines):
        if re.fullmatch(r"=+( +=+)+", lines[i]):
            spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[i])]
            border = lines[i]
            rows = []
            i += 1
            borders = 1
            while i < len(lines) and borders < 3:
                if lines[i] == border:
                    borders += 1
                elif lines[i].strip():
                    line = lines[i]
                    cells = []
                    for index, (start, end) in enumerate(spans):
                        stop = spans[index + 1][0] if index + 1 < len(spans) else len(line)
                        cells.append(line[start:stop].strip())
                    rows.append(cells)
                i += 1
            tables.append(rows)
        else:
            i += 1
    return tables


def find_table(tables, header):
    for table in tables:
        if table and [cell.lower() for cell in table[0]] == header:
            return table[1:]
    raise CheckError("no table with columns %s in the interface note" % ", ".join(header))


def bit_range(text):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        raise CheckError("bad bit range '%s'" % text)
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1


def plain(text):
    return text.replace("``", "").strip()


class Expectations:
    def __init__(self):
        self.items = []
        self.field_bases = set()

    def add(self, expression, value, source):
        self.items.append((expression, value, source))

    def field(self, name, low, width, source):
        self.field_bases.add(name)
        self.add(name + "_LSB", low, source)
        self.add(name + "_WIDTH", width, source)
        mask = ((1 << width) - 1) << low
        self.add("STN_FIELD_MASK(%s)" % name, mask, source)
        self.add("STN_FIELD_GET(%s, 0x%Xu)" % (name, mask), (1 << width) - 1, source)
        self.add("STN_FIELD_SET(%s, 0xFFFFFFFFu)" % name, mask, source)


def named_choices(meaning, members, prefix, header_prefix, expect, source):
    """Values like '0 decode, 1 encode' against enum members and header macros."""
    found = 0
    for number, word in re.findall(r"(\d+) ([A-Za-z][\w-]*)", meaning):
        key = word.upper().replace("-", "_")
        candidates = [m for m in members if m[len(prefix):].startswith(key)]
        if len(candidates) != 1:
            raise CheckError("%s: '%s %s' names no single member of %s" %
                             (source, number, word, prefix))
        member = candidates[0]
        if members[member] != int(number):
            raise CheckError("%s: %s is %d in the note, %d in the package" %
                             (source, member, int(number), members[member]))
        expect.add(header_prefix + member[len(prefix):], int(number), source)
        found += 1
    if found != len(members):
        raise CheckError("%s: %d values in the note, %d in the package" %
                         (source, found, len(members)))


def register_map(tables, names, expect):
    rows = find_table(tables, ["offset", "name", "access", "contents"])
    registers = []
    for cells in rows:
        if cells[0]:
            registers.append([cells[0], plain(cells[1]), cells[2], cells[3]])
        else:
            registers[-1][3] += " " + cells[3]

    # Register fields named by a word of their description
    field_names = {
        ("STATUS", "busy"): "STN_STATUS_BUSY",
        ("STATUS", "halted"): "STN_STATUS_HALTED",
        ("IRQ_ENABLE", "enables"): "STN_IRQ_ENABLE_EN",
        ("IRQ_STATUS", "pending"): "STN_IRQ_STATUS_PENDING",
        ("HALT", "halted"): "STN_HALT_HALTED",
        ("HALT", "index"): "STN_HALT_INDEX",
        ("RESUME", "resumes"): "STN_RESUME_GO",
        ("PERM", "column"): "STN_PERM_ENTRY",
    }
    index_registers = {"RING_PI", "DISPATCH_IDX", "CQ_PI", "CQ_CI"}
    source = "interface note, register map"
    index_fields = set()

    for offset, name, access, contents in registers:
        base_name = re.sub(r"\[.*", "", name)
        span = re.fullmatch(r"0x([0-9A-F]+)(?:-0x([0-9A-F]+))?", offset)
        if not span:
            raise CheckError("%s: bad offset '%s'" % (source, offset))
        start = int(span.group(1), 16)
        end = int(span.group(2), 16) if span.group(2) else None
        if access not in ("RO", "RW", "WO"):
            raise CheckError("%s: bad access '%s' of %s" % (source, access, name))

        if end is None:
            package_offset = names.get("REG_" + base_name)
            if package_offset != start:
                raise CheckError("%s: %s at 0x%03X, package REG_%s is %s" %
                                 (source, name, start, base_name, package_offset))
            expect.add("STN_REG_" + base_name, start, source)
        elif base_name == "PERM":
            entries = int(re.fullmatch(r"PERM\[0\.\.(\d+)\]", name).group(1)) + 1
            if names["REG_PERM_BASE"] != start or entries != names["SUBBLOCK_COLS"]:
                raise CheckError("%s: PERM area disagrees with the package" % source)
            if end != start + 4 * (entries - 1):
                raise CheckError("%s: PERM area ends at 0x%03X" % (source, end))
            expect.add("STN_REG_PERM_BASE", start, source)
            expect.add("STN_PERM_ENTRIES", entries, source)
            for i in range(entries):
                expect.add("STN_REG_PERM(%du)" % i, start + 4 * i, source)
        else:
            formula = re.search(r"0x([0-9A-F]+) \+ (\d+)s \+ (\d+)w", contents)
            if not formula:
                raise CheckError("%s: no address formula for %s" % (source, name))
            base, slot_stride, word_stride = (int(formula.group(1), 16), int(formula.group(2)),
                                              int(formula.group(3)))
            slots = names["RING_SLOTS"]
            words = names["DESC_WORDS" if base_name == "DESC" else "CMPL_WORDS"]
            if base != start or names["REG_%s_BASE" % base_name] != start:
                raise CheckError("%s: %s base disagrees with the package" % (source, name))
            if end != start + slot_stride * (slots - 1) + word_stride * (words - 1):
                raise CheckError("%s: %s area ends at 0x%03X" % (source, name, end))
            expect.add("STN_REG_%s_BASE" % base_name, start, source)
            expect.add("STN_%s_WORDS" % base_name, words, source)
            for s in range(slots):
                for w in range(words):
                    expect.add("STN_REG_%s(%du, %du)" % (base_name, s, w),
                               start + slot_stride * s + word_stride * w, source)

        value = re.fullmatch(r"0x([0-9A-F]{8})", contents)
        if value:
            package_name = {"ID": "BLOCK_ID", "VERSION": "BLOCK_VERSION"}[base_name]
            if names[package_name] != int(value.group(1), 16):
                raise CheckError("%s: %s value disagrees with %s" % (source, name, package_name))
            expect.add("STN_%s_VALUE" % base_name, int(value.group(1), 16), source)

        for match in re.finditer(r"bits? (\d+(?::\d+)?),? (\w+)", contents):
            low, width = bit_range(match.group(1))
            if base_name in index_registers:
                index_fields.add((low, width))
                continue
            key = (base_name, match.group(2))
            if key not in field_names:
                raise CheckError("%s: field '%s' of %s has no header name" %
                                 (source, match.group(0), name))
            expect.field(field_names[key], low, width, source)

    if len(index_fields) != 1:
        raise CheckError("%s: ring index registers disagree on their bits" % source)
    low, width = index_fields.pop()
    if width != names["IDX_W"]:
        raise CheckError("%s: index width %d, package IDX_W %d" % (source, width, names["IDX_W"]))
    expect.field("STN_INDEX", low, width, source)
    expect.add("STN_INDEX_MASK", ((1 << width) - 1) << low, source)
    expect.add("STN_RING_SLOTS", names["RING_SLOTS"], source)


def word_table(tables, header, names, enums, expect, kind):
    rows = find_table(tables, header)
    source = "interface note, %s" % kind
    word_number = None
    word_name = None
    for cells in rows:
        word, bits, field = cells[0], cells[1], plain(cells[2])
        meaning = cells[3]
        if not (word or bits or field):
            continue
        if word:
            single = re.fullmatch(r"(\d+)(?: ``(\w+)``)?", word)
            if single:
                word_number = int(single.group(1))
                word_name = single.group(2)
            else:
                word_number = None
                word_name = None
                span = re.fullmatch(r"(\d+) to (\d+)", word)
                access = re.fullmatch(r"ACCESS\[m\]", field)
                if span and access:
                    first, last = int(span.group(1)), int(span.group(2))
                    if names["CMPL_ACC_BASE"] != first or \
                            names["ACC_COUNTERS"] != last - first + 1:
                        raise CheckError("%s: ACCESS words disagree with the package" % source)
                    expect.add("STN_ACCESS_COUNTERS", last - first + 1, source)
                    for m in range(last - first + 1):
                        expect.add("STN_CMPL_ACCESS(%du)" % m, first + m, source)
                elif field != "reserved":
                    raise CheckError("%s: unexpected row '%s'" % (source, word))
                continue
        if word_number is None or field == "reserved":
            continue

        prefix = "DESC" if kind == "descriptor" else "CMPL"
        low, width = bit_range(bits)
        if word_name:
            package_name = "%s_%s" % (prefix, word_name)
            if names.get(package_name) != word_number:
                raise CheckError("%s: word %s is %d, package %s is %s" %
                                 (source, word_name, word_number, package_name,
                                  names.get(package_name)))
            expect.add("STN_%s_%s" % (prefix, word_name), word_number, source)
            if width < 32:
                expect.field("STN_%s_%s" % (word_name, field), low, width, source)
        else:
            # A whole-word field names its word, as DESC_<field> or DESC_<field>_ADDR
            package_value = names.get("%s_%s" % (prefix, field),
                                      names.get("%s_%s_ADDR" % (prefix, field)))
            if package_value != word_number or width != 32:
                raise CheckError("%s: word %d (%s) disagrees with the package" %
                                 (source, word_number, field))
            expect.add("STN_%s_%s" % (prefix, field), word_number, source)

        if (word_name, field) == ("CTRL", "TYPE"):
            named_choices(meaning, enums["job_type_e"], "JOB_", "STN_JOB_", expect, source)
        if (word_name, field) == ("CTRL", "MODE"):
            named_choices(meaning, enums["dec_mode_e"], "MODE_", "STN_MODE_", expect, source)


def completion_codes(tables, path, enums, expect):
    source = "interface note, completion"
    text = open(path, encoding="utf-8").read()
    for field, enum, prefix, header_prefix in (("STOP", "stop_reason_e", "STOP_", "STN_STOP_"),
                                               ("CRC", "crc_result_e", "CRC_", "STN_CRC_")):
        match = re.search(r"\n\s+\d+:\d+\s+%s\s+(.*)\n" % field, text)
        if not match:
            raise CheckError("%s: no %s field" % (source, field))
        named_choices(match.group(1), enums[enum], prefix, header_prefix, expect, source)

    ids = {int(cells[0]) for cells in find_table(tables, ["id", "stream"])}
    codes = set()
    for cells in find_table(tables, ["status", "meaning"]):
        if re.fullmatch(r"0x[0-9A-F]{2}", cells[0]):
            codes.add(int(cells[0], 16))
        else:
            base = re.fullmatch(r"0x([0-9A-F]{2}) \+ ID", cells[0])
            if not base:
                raise CheckError("%s: bad status code '%s'" % (source, cells[0]))
            codes.update(int(base.group(1), 16) + i for i in ids)
    status = enums["status_e"]
    if set(status.values()) != codes:
        raise CheckError("%s: status codes of the note and the package differ" % source)
    for member, value in status.items():
        expect.add("STN_JOB_" + member, value, "package status_e")

    # The completion's counter list and the access-counter section name the same counters
    members = enums["acc_counter_e"]
    for header in (["m", "name", "counts"], ["m", "counter", "wrappers"]):
        listed = {}
        for cells in find_table(tables, header):
            if cells[0]:
                listed["ACC_" + plain(cells[1])] = int(cells[0])
        if listed != members:
            raise CheckError("%s: counters of the table '%s' and the package acc_counter_e "
                             "differ" % (source, ", ".join(header)))
    for member, value in members.items():
        expect.add("STN_" + member, value, "package acc_counter_e")


# HEADER

def header_macros(path):
    text = open(path, encoding="utf-8").read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = text.replace("\\\n", " ")
    return set(re.findall(r"^\s*#\s*define\s+(\w+)", text, flags=re.M))


# The C compiler evaluates each header expression against the expected value
def compile_checks(header, expect, compiler):
    lines = ['#include "%s"' % os.path.abspath(header)]
    for number, (expression, value, source) in enumerate(expect.items):
        message = "%s must be 0x%X (%s)" % (expression, value, source)
        lines.append('_Static_assert((%s) == 0x%Xu, "%s");' % (expression, value, message))
    with tempfile.TemporaryDirectory() as folder:
        unit = os.path.join(folder, "check_header.c")
        with open(unit, "w", encoding="utf-8") as out:
            out.write("\n".join(lines) + "\n")
        try:
            result = subprocess.run([compiler, "-std=c11", "-Wall", "-Wextra", "-Werror",
                                     "-fsyntax-only", unit], capture_output=True, text=True)
        except OSError as error:
            raise CheckError("C compiler '%s' did not run: %s" % (compiler, error))
    if result.returncode != 0:
        failures = [line for line in result.stderr.splitlines() if "error" in line]
        raise CheckError("header check failed:\n  " + "\n  ".join(failures[:20] or
                                                                   [result.stderr.strip()]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--pkg", required=True)
    parser.add_argument("--doc", required=True)
    parser.add_argument("--header", required=True)
    parser.add_argument("--cc", default="cc")
    args = parser.parse_args()

    try:
        names, enums = parse_package(args.pkg)
        tables = rst_tables(args.doc)
        expect = Expectations()
        register_map(tables, names, expect)
        word_table(tables, ["word", "bits", "field", "meaning"], names, enums, expect,
                   "descriptor")
        completion = [t for t in tables if t and [c.lower() for c in t[0]] ==
                      ["word", "bits", "field", "meaning"]]
        if len(completion) != 2:
            raise CheckError("expected the descriptor and completion tables")
        word_table([completion[1]], ["word", "bits", "field", "meaning"], names, enums, expect,
                   "completion")
        completion_codes(tables, args.doc, enums, expect)

        defined = header_macros(args.header) - {"STN_REGS_H"}
        checked = set()
        for expression, _, _ in expect.items:
            checked.update(re.findall(r"STN_\w+", expression))
        checked -= expect.field_bases
        missing = sorted(checked - defined)
        if missing:
            raise CheckError("header lacks: " + ", ".join(missing))
        helpers = {name for name in defined if name.startswith("STN_FIELD_")}
        unchecked = sorted(defined - checked - helpers)
        if unchecked:
            raise CheckError("header macros with no check: " + ", ".join(unchecked))
        compile_checks(args.header, expect, args.cc)
    except CheckError as error:
        print("check_header: %s" % error)
        print("check_header: 0 passed, 1 failed")
        return 1

    print("check_header: %d passed, 0 failed" % len(expect.items))
    return 0


if __name__ == "__main__":
    sys.exit(main())
