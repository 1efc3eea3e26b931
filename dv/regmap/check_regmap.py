#!/usr/bin/env python3
"""Compare the port and register tables of doc/interface.rst with mv_switch, the headers and mv_pkg."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import read_known  # noqa: E402

BUILDS = {"large": "MV_BUILD_LARGE", "small": "MV_BUILD_SMALL", "formal": "MV_BUILD_FORMAL"}
NUM_CLASSES = 8
FULL = 0xFFFFFFFF
ACCESS = {"RO", "RW", "W1C", "WO", "shadow"}

# header and testbench abbreviations, and the words the document uses for them
SYNONYMS = {
    "addr": ["address"],
    "ptr": ["pointer"],
    "ref": ["reference"],
    "stat": ["statistics", "counter"],
    "shift": ["time constant"],
    "double": ["two"],
    "sub": ["class or memory"],
    "field": ["class or memory"],
}

# package constants that size each field, exactly or at least
WIDTHS = [
    ("OUT_ENABLE", 0, "NumPorts", "eq"),
    ("CLASS_TIER", None, "TierWidth", "eq"),
    ("LOSSLESS", 0, "NumClasses", "eq"),
    ("RATE_CFG", 0, "RateShiftWidth", "eq"),
    ("RATE_CFG", 1, "CeilingWidth", "eq"),
    ("RATE_CFG", 2, "RateWidth", "eq"),
    ("AGE_LIMIT", 0, "AgeWidth", "eq"),
    # cell counts are 12 bits in every build and take effect clipped to 2C - 1
    ("XON_HYST", 0, "LenWidth", "ge"),
    ("ALPHA", None, "AlphaWidth", "eq"),
    ("RESERVED_MIN", 0, "LenWidth", "ge"),
    ("DRR_QUANTUM", 0, "QuantumWidth", "eq"),
    ("HEADROOM", 0, "LenWidth", "ge"),
    ("INT_ENABLE", 0, "IntBits", "eq"),
    ("GROUP_INDEX", 0, "GroupWidth", "ge"),
    ("GROUP_DATA", 0, "NumPorts", "eq"),
    ("FENCED", 0, "NumPorts", "eq"),
    ("ECC_FIRST", 1, "MemIdWidth", "eq"),
    ("ECC_FIRST", 2, "PortWidth", "ge"),
    ("ECC_FIRST", 3, "PtrWidth", "ge"),
    ("ERR_INJECT", 1, "MemIdWidth", "eq"),
    ("ERR_INJECT", 2, "PortWidth", "ge"),
    ("OUT_ACTIVE", 0, "NumPorts", "eq"),
    ("FLUSH_BUSY", 0, "NumPorts", "eq"),
    ("STAT_SELECT", 1, "PortWidth", "ge"),
    ("STAT_SELECT", 2, "ClassWidth", "ge"),
    ("BUF_USED", 0, "LenWidth", "ge"),
]

# symbols of the builds table and the package constants that hold them
BUILD_SYMBOLS = {"N": "NumPorts", "W": "DataWidth", "S": "SlotCycles", "C": "CellsPerInput",
                 "G": "NumGroups", "E": "EgressCells", "L": "NumEngines"}
HEADER_BUILD = {"MV_NUM_PORTS": "N", "MV_SLOT_CYCLES": "S", "MV_CELLS_PER_INPUT": "C",
                "MV_NUM_GROUPS": "G", "MV_EGRESS_CELLS": "E", "MV_NUM_ENGINES": "L"}


class Report:
    def __init__(self, known):
        self.known = known
        self.failures = 0
        self.known_failures = 0
        self.checks = 0
        self.seen_keys = set()

    def check(self, condition, message, key=None):
        self.checks += 1
        if condition:
            return
        if key and key in self.known:
            self.known_failures += 1
            self.seen_keys.add(key)
            print(f"KNOWN {key}: {message}")
            return
        self.failures += 1
        print(f"FAIL {message}")

    def fail(self, message):
        self.check(False, message)


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def words_match(name, text):
    text = text.lower()
    for word in name.lower().split("_"):
        if not word:
            continue
        if word in text or any(alternative in text for alternative in SYNONYMS.get(word, [])):
            continue
        return False
    return True


def number(text):
    text = text.replace("_", "").replace(",", "")
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def show(value):
    return "none" if value is None else f"{value:#x}"


def low_bit(mask):
    return (mask & -mask).bit_length() - 1


# document tables

def list_tables(path, report):
    lines = open(path).read().splitlines()
    tables = []
    index = 0
    while index < len(lines):
        if lines[index].strip() != ".. list-table::":
            index += 1
            continue
        index += 1
        while index < len(lines) and lines[index].strip().startswith(":"):
            index += 1
        rows = []
        while index < len(lines):
            line = lines[index]
            if line.strip() == "":
                index += 1
                continue
            if not line.startswith("   "):
                break
            row_match = re.match(r"^   \* - ?(.*)$", line)
            cell_match = re.match(r"^     - ?(.*)$", line)
            continued = re.match(r"^       (\S.*)$", line)
            if row_match:
                rows.append([row_match.group(1).strip()])
            elif cell_match and rows:
                rows[-1].append(cell_match.group(1).strip())
            elif continued and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + continued.group(1).strip()).strip()
            else:
                report.fail(f"{path}:{index + 1}: table line not parsed: {line.strip()}")
            index += 1
        if rows:
            width = len(rows[0])
            for row in rows[1:]:
                if len(row) != width:
                    report.fail(f"{path}: row of {len(row)} cells in a table of {width}: {row}")
            tables.append(rows)
    return tables


def find_table(tables, header, report):
    for table in tables:
        if [cell.lower() for cell in table[0]] == header:
            return table[1:]
    report.fail(f"doc: no table with the columns {', '.join(header)}")
    return []


def parse_builds(rows, report):
    builds = {build: {} for build in BUILDS}
    for row in rows:
        symbol = re.search(r"(?:^|[\s,])([A-Z])(?=$|[\s,(])", row[0])
        if not symbol or len(row) != 4:
            report.fail(f"doc builds: row not parsed: {row}")
            continue
        for build, cell in zip(BUILDS, row[1:]):
            try:
                builds[build][symbol.group(1)] = number(cell)
            except ValueError:
                report.fail(f"doc builds: value not parsed: {row[0]} {build} {cell}")
    return builds


def evaluate(expression, names):
    expression = re.sub(r"(\d)([A-Za-z(])", r"\1*\2", expression.replace(" ", ""))
    if not re.fullmatch(r"[0-9A-Za-z+\-*/()]+", expression):
        raise ValueError(expression)
    return int(eval(expression.replace("/", "//"), {"__builtins__": {}}, names))


def parse_fields(text, symbols, report, where):
    tokens = list(re.finditer(r"(?<![\w\]])\[([0-9Nc+\-* ]+)(?::([0-9Nc+\-* ]+))?\]", text))
    if not tokens:
        return [(FULL, text)]
    fields = []
    for position, token in enumerate(tokens):
        end = tokens[position + 1].start() if position + 1 < len(tokens) else len(text)
        description = text[token.end():end].strip(" ,")
        indices = range(NUM_CLASSES) if "c" in token.group(0) else [None]
        for index in indices:
            names = dict(symbols)
            if index is not None:
                names["c"] = index
            try:
                high = evaluate(token.group(1), names)
                low = evaluate(token.group(2), names) if token.group(2) else high
            except (ValueError, SyntaxError, NameError):
                report.fail(f"doc {where}: field not parsed: {token.group(0)}")
                continue
            if not 0 <= low <= high <= 31:
                report.fail(f"doc {where}: field {token.group(0)} outside 31:0")
                continue
            fields.append((((1 << (high - low + 1)) - 1) << low, description))
    return fields


def parse_reset(text, fields, symbols, report, where):
    text = text.strip()
    if text == "":
        return None
    if re.fullmatch(r"0x[0-9A-Fa-f_]+|[0-9][0-9,]*", text):
        return number(text)
    if text == "all ones":
        return sum(mask for mask, _ in fields)
    if text == "build":
        value = 0
        for mask, description in fields:
            if description not in symbols:
                report.fail(f"doc {where}: build field {description} is no build symbol")
                return None
            value |= symbols[description] << low_bit(mask)
        return value
    indexed = re.fullmatch(r"\w+ c = (.+)", text)
    if indexed and len(fields) == NUM_CLASSES:
        return sum(evaluate(indexed.group(1), {"c": c}) << low_bit(mask)
                   for c, (mask, _) in enumerate(fields))
    try:
        return evaluate(text, symbols)
    except (ValueError, SyntaxError, NameError):
        report.fail(f"doc {where}: reset value not parsed: {text}")
        return None


def parse_registers(rows, symbols, report):
    registers = {}
    for row in rows:
        if len(row) != 5:
            continue
        address, name, access, reset, fields = row
        address_match = re.fullmatch(r"0x([0-9A-Fa-f]+)(?:\s*\+\s*4([ci]))?", address)
        name_match = re.fullmatch(r"``([A-Z0-9_]+)(?:\[([ci])\])?``", name)
        if not address_match or not name_match or access not in ACCESS:
            report.fail(f"doc registers: row not parsed: {row[:3]}")
            continue
        if address_match.group(2) != name_match.group(2):
            report.fail(f"doc registers: {name} indexed unlike its address {address}")
            continue
        register = name_match.group(1)
        index = address_match.group(2)
        count = {None: 1, "c": NUM_CLASSES, "i": symbols["N"]}[index]
        field_list = parse_fields(fields, symbols, report, register)
        registers[register] = {
            "base": int(address_match.group(1), 16),
            "index": index,
            "count": count,
            "access": access,
            "fields": field_list,
            "reset": parse_reset(reset, field_list, symbols, report, register),
        }
    return registers


def parse_statistics(rows, report):
    sets = {}
    for row in rows:
        if len(row) != 5 or not row[0].isdigit():
            report.fail(f"doc statistics: row not parsed: {row}")
            continue
        sets[row[1]] = int(row[0])
    return sets


def parse_memories(text, report):
    sentence = re.search(r"Memory numbers in .*? are (.*?)\.\s", text, re.S)
    if not sentence:
        report.fail("doc: the memory numbers are not stated")
        return {}
    memories = {}
    for value, name in re.findall(r"(\d+) for the ([a-z ]+?)(?=,| and|$)", " ".join(sentence.group(1).split())):
        memories[name.strip()] = int(value)
    if not memories:
        report.fail("doc: the memory numbers are not parsed")
    return memories


# package constants

def package_constants(path, define):
    values = {"clog2": lambda value: max(0, (int(value) - 1).bit_length())}
    active = [True]
    taken = [True]
    for line in open(path):
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", line)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                hit = (name == define) == (kind == "ifdef")
                active.append(active[-1] and hit)
                taken.append(hit)
            elif kind == "elsif":
                hit = not taken[-1] and name == define
                active[-1] = active[-2] and hit
                taken[-1] = taken[-1] or hit
            elif kind == "else":
                active[-1] = active[-2] and not taken[-1]
                taken[-1] = True
            else:
                active.pop()
                taken.pop()
            continue
        if not active[-1]:
            continue
        match = re.match(r"\s*localparam\s+(?:int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);", line)
        if not match:
            continue
        expression = match.group(2).strip()
        expression = re.sub(r"\d+'[dD](\d+)", r"\1", expression)
        expression = re.sub(r"\d+'[hH]([0-9A-Fa-f_]+)", lambda hit: str(int(hit.group(1).replace("_", ""), 16)), expression)
        expression = expression.replace("$clog2", "clog2")
        ternary = re.fullmatch(r"\((.+?)\)\s*\?\s*(.+?)\s*:\s*(.+)", expression)
        if ternary:
            expression = f"({ternary.group(2)}) if ({ternary.group(1)}) else ({ternary.group(3)})"
        expression = re.sub(r"(?<![/])/(?![/])", "//", expression)
        try:
            values[match.group(1)] = int(eval(expression, {"__builtins__": {}}, values))
        except Exception:
            pass
    del values["clog2"]
    return values


# header values, through the compiler

def header_macros(path):
    macros = []
    for line in open(path):
        match = re.match(r"#define\s+(MV_\w+)(?:\(([^)]*)\))?", line)
        if match and match.group(1) != "MV_REGS_H":
            parameters = [p.strip() for p in match.group(2).split(",")] if match.group(2) else []
            macros.append((match.group(1), parameters))
    return macros


def tb_names(path):
    text = open(path).read()
    constants = re.findall(r"constexpr\s+(?:uint32_t|int)\s+(k\w+)\s*=", text)
    functions = [(name, [p.split()[-1] for p in parameters.split(",")])
                 for name, parameters in re.findall(r"inline\s+\w+\s+(\w+)\(([^)]*)\)", text)]
    return constants, functions


def run(command, **options):
    try:
        return subprocess.run(command, capture_output=True, text=True, **options)
    except OSError as error:
        return subprocess.CompletedProcess(command, 127, "", str(error))


def run_program(build, source, arguments, report):
    os.makedirs(arguments.build_dir, exist_ok=True)
    source_path = os.path.join(arguments.build_dir, f"values_{build}.cpp")
    binary = os.path.join(arguments.build_dir, f"values_{build}")
    with open(source_path, "w") as handle:
        handle.write(source)
    for language, flags in (("c", ["-std=c99"]), ("c++", ["-std=c++17"])):
        header_only = run(
            [arguments.cc if language == "c" else arguments.cxx, "-x", language, *flags, "-fsyntax-only",
             "-Wall", "-Wextra", "-Werror", f"-D{BUILDS[build]}", "-"],
            input=f'#include "{arguments.header}"\n')
        report.check(header_only.returncode == 0,
                     f"{build}: {arguments.header} does not compile as {language}: {header_only.stderr.strip()}")
    compiled = run([arguments.cxx, "-std=c++17", "-Wall", "-Werror", f"-D{BUILDS[build]}", "-o", binary, source_path])
    if compiled.returncode != 0:
        report.fail(f"{build}: value program does not compile: {compiled.stderr.strip()}")
        return {}
    output = run([binary])
    if output.returncode != 0:
        report.fail(f"{build}: value program failed: {output.stderr.strip()}")
        return {}
    values = {}
    for line in output.stdout.splitlines():
        name, _, value = line.partition(" ")
        values[name] = int(value, 16)
    return values


def value_program(headers, macros, tb_constants, tb_functions, registers, symbols):
    lines = ['#include <cstdio>', '#include <cstdint>', *[f'#include "{header}"' for header in headers],
             "static void put(const char *name, unsigned long long value) {",
             '  std::printf("%s %llx\\n", name, value);', "}", "int main() {"]

    def put(label, expression):
        lines.append(f'  put("{label}", (unsigned long long)({expression}));')

    for name, parameters in macros:
        if not parameters:
            put(name, name)
        elif len(parameters) == 1:
            count = symbols["N"] if parameters[0] == "i" else NUM_CLASSES
            for index in range(count):
                put(f"{name}({index})", f"{name}({index}u)")
        else:
            register = registers.get(name[3:])
            for position, parameter in enumerate(parameters):
                field = matching_field(register, parameter) if register else None
                if field is None:
                    continue
                arguments = ["0u"] * len(parameters)
                arguments[position] = f"{field >> low_bit(field):#x}u"
                put(f"{name}.{parameter}", f"{name}({', '.join(arguments)})")
    for name in tb_constants:
        put(name, f"mv::reg::{name}")
    for name, parameters in tb_functions:
        register = registers.get(name.upper()) or registers.get("_".join(name.upper().split("_")[:2]))
        if register is None:
            continue
        if name.upper() in registers:
            for position, parameter in enumerate(parameters):
                field = matching_field(register, parameter)
                if field is None:
                    continue
                arguments = ["0"] * len(parameters)
                arguments[position] = f"{field >> low_bit(field):#x}"
                put(f"{name}.{parameter}", f"mv::reg::{name}({', '.join(arguments)})")
        else:
            for mask, _ in register["fields"]:
                put(f"{name}.{mask:x}", f"mv::reg::{name}({mask:#x}u)")
    lines += ["  return 0;", "}", ""]
    return "\n".join(lines)


def matching_field(register, name):
    hits = [mask for mask, description in register["fields"] if words_match(name, description)]
    return hits[0] if len(hits) == 1 else None


def top_ports(path, package, report):
    text = open(path).read()
    header = re.search(r"module\s+mv_switch\b.*?\(\s*\n(.*?)\n\);", text, re.S)
    if not header:
        report.fail(f"{path}: no port list of mv_switch")
        return {}
    ports = {}
    for line in header.group(1).splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        match = re.fullmatch(r"(input|output)\s+logic\s*((?:\[[^\]]+\]\s*)*)(\w+),?", line)
        if not match:
            report.fail(f"{path}: port line not parsed: {line}")
            continue
        width = 1
        for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", match.group(2)):
            try:
                width *= evaluate(high, package) - evaluate(low, package) + 1
            except (ValueError, SyntaxError, NameError, TypeError):
                report.fail(f"{path}: port width not evaluated: {line}")
        ports[match.group(3)] = (match.group(1) == "input" and "in" or "out", width)
    return ports


def check_ports(build, rows, package, symbols, arguments, report):
    ports = top_ports(arguments.top, package, report)
    documented = set()
    for row in rows:
        names = re.findall(r"``(\w+)``", row[0])
        width_text = row[2].replace(" each", "").replace(" x ", "*")
        if not names or row[1] not in ("in", "out"):
            report.fail(f"doc ports: row not parsed: {row[:3]}")
            continue
        try:
            width = evaluate(width_text, symbols)
        except (ValueError, SyntaxError, NameError):
            report.fail(f"doc ports: width not parsed: {row[2]}")
            continue
        for name in names:
            documented.add(name)
            report.check(ports.get(name) == (row[1], width),
                         f"{build}: port {name} is {ports.get(name)} in mv_switch, doc {(row[1], width)}")
    for name in sorted(set(ports) - documented):
        report.fail(f"{build}: port {name} of mv_switch is not in the document")


# comparisons

def check_build(build, doc, package, arguments, report):
    symbols = doc["builds"][build]
    registers = doc["registers"][build]
    for symbol, constant in BUILD_SYMBOLS.items():
        report.check(package.get(constant) == symbols.get(symbol),
                     f"{build}: doc {symbol} = {symbols.get(symbol)}, package {constant} = {package.get(constant)}")
    report.check(package.get("NumClasses") == NUM_CLASSES, f"{build}: package NumClasses is not {NUM_CLASSES}")

    missing = sorted(set(REQUIRED) - set(registers))
    if missing:
        report.fail(f"{build}: the document lists no {', '.join(missing)}")
        return

    macros = header_macros(arguments.header)
    tb_constants, tb_functions = tb_names(arguments.tb_header)
    headers = [arguments.header, arguments.tb_header]
    values = run_program(build, value_program(headers, macros, tb_constants, tb_functions, registers, symbols),
                         arguments, report)
    if not values:
        return
    names = [name for name, _ in macros]
    register_names = sorted(registers, key=len, reverse=True)
    classified = set()

    def owner(macro, suffix):
        body = macro[3:-len(suffix)] if suffix else macro[3:]
        for register in register_names:
            if body == register or body.startswith(register + "_"):
                return register, body[len(register) + 1:]
        return None, None

    # build and common values
    for macro, symbol in HEADER_BUILD.items():
        classified.add(macro)
        report.check(values.get(macro) == symbols[symbol], f"{build}: {macro} = {values.get(macro)}, doc {symbol} = {symbols[symbol]}")
    classified.update({"MV_NUM_CLASSES", "MV_PORT_MASK"})
    report.check(values.get("MV_NUM_CLASSES") == NUM_CLASSES, f"{build}: MV_NUM_CLASSES = {values.get('MV_NUM_CLASSES')}")
    report.check(values.get("MV_PORT_MASK") == (1 << symbols["N"]) - 1, f"{build}: MV_PORT_MASK = {values.get('MV_PORT_MASK', 0):#x}")

    # addresses
    header_registers = set()
    for macro, parameters in macros:
        if not macro.endswith("_ADDR") or len(parameters) > 1:
            continue
        register = macro[3:-5]
        classified.add(macro)
        header_registers.add(register)
        if register not in registers:
            report.fail(f"{build}: {macro} names a register that the document does not list")
            continue
        entry = registers[register]
        report.check(bool(parameters) == (entry["index"] is not None), f"{build}: {macro} indexed unlike the document")
        for index in range(entry["count"]):
            label = f"{macro}({index})" if parameters else macro
            expected = entry["base"] + 4 * index
            report.check(values.get(label) == expected, f"{build}: {label} = {values.get(label, -1):#x}, doc {expected:#x}")
    for register in sorted(set(registers) - header_registers):
        report.fail(f"{build}: {register} is in the document but has no address in {arguments.header}")

    # registers do not overlap, and every address is 32-bit aligned below 0x1000
    used = {}
    for register, entry in registers.items():
        for index in range(entry["count"]):
            address = entry["base"] + 4 * index
            report.check(address % 4 == 0 and address < 0x1000, f"{build}: doc {register} at {address:#x} is not a word address")
            report.check(address not in used, f"{build}: doc {register} and {used.get(address)} share {address:#x}")
            used[address] = register

    # interrupt masks serve INT_STATUS and INT_ENABLE together
    groups = {register: [register] for register in registers if register not in ("INT_STATUS", "INT_ENABLE")}
    groups["INT"] = ["INT_STATUS", "INT_ENABLE"]

    def group_of(macro, suffix):
        body = macro[3:-len(suffix)] if suffix else macro[3:]
        if body == "INT" or body.startswith("INT_") and not body.startswith("INT_STATUS") and not body.startswith("INT_ENABLE"):
            return "INT", body[4:]
        return owner(macro, suffix)

    # field masks and shifts
    header_masks = {}
    for macro, parameters in macros:
        suffix = "_MASK" if macro.endswith("_MASK") else "_SHIFT" if macro.endswith("_SHIFT") else None
        if suffix is None or len(parameters) > 1:
            continue
        group, field = group_of(macro, suffix)
        if group is None:
            continue
        classified.add(macro)
        labels = [f"{macro}({index})" for index in range(NUM_CLASSES)] if parameters else [macro]
        if suffix == "_SHIFT":
            for label in labels:
                mask_label = re.sub(r"_SHIFT(?=\(|$)", "_MASK", label)
                report.check(mask_label in values and values.get(label) == low_bit(values[mask_label]),
                             f"{build}: {label} = {values.get(label)} does not match {mask_label}")
            continue
        for label in labels:
            header_masks.setdefault(group, []).append((values.get(label), field))
    for group, members in groups.items():
        doc_fields = [(mask, description) for member in members for mask, description in registers[member]["fields"]]
        header_fields = header_masks.get(group, [])
        expected = sorted(mask for mask, _ in doc_fields)
        seen = sorted(mask for mask, _ in header_fields) or [FULL]
        report.check(seen == expected, f"{build}: {group} field masks {[hex(m) for m in seen]}, doc {[hex(m) for m in expected]}")
        for mask, field in header_fields:
            if not field:
                continue
            descriptions = [description for doc_mask, description in doc_fields if doc_mask == mask]
            report.check(any(words_match(field, description) for description in descriptions),
                         f"{build}: MV_{group}_{field}_MASK {mask:#x} is not the doc field {field.lower()}")

    # reset values
    for macro, parameters in macros:
        if not macro.endswith("_RESET"):
            continue
        register, field = group_of(macro, "_RESET")
        if register == "INT":
            register, field = owner(macro, "_RESET")
        classified.add(macro)
        if register is None or field:
            report.fail(f"{build}: {macro} is the reset of no documented register")
            continue
        report.check(registers[register]["reset"] is not None, f"{build}: {macro} defined, the document gives no reset")
        report.check(values.get(macro) == registers[register]["reset"],
                     f"{build}: {macro} = {show(values.get(macro))}, doc {show(registers[register]['reset'])}")
    for register, entry in registers.items():
        if entry["reset"] is not None:
            report.check(f"MV_{register}_RESET" in names, f"{build}: doc gives a reset of {register}, {arguments.header} none")

    # field constructors
    for macro, parameters in macros:
        if len(parameters) <= 1:
            continue
        classified.add(macro)
        register = registers.get(macro[3:])
        if register is None:
            report.fail(f"{build}: {macro} builds no documented register")
            continue
        for parameter in parameters:
            field = matching_field(register, parameter)
            report.check(field is not None and values.get(f"{macro}.{parameter}") == field,
                         f"{build}: {macro} puts {parameter} at {values.get(f'{macro}.{parameter}', 0):#x}, doc {show(field)}")

    # counter sets, memories and counter width
    statistics = doc["statistics"]
    memories = doc["memories"]
    for macro, _ in macros:
        if macro in classified:
            continue
        if macro == "MV_STAT_COUNTER_BITS":
            classified.add(macro)
            report.check(values.get(macro) == doc["counter_bits"] == package.get("CounterWidth"),
                         f"{build}: {macro} = {values.get(macro)}, doc {doc['counter_bits']}, package {package.get('CounterWidth')}")
        elif macro.startswith("MV_STAT_"):
            classified.add(macro)
            hits = [number for name, number in statistics.items() if words_match(macro[8:], name)]
            report.check(len(hits) == 1 and values.get(macro) == hits[0], f"{build}: {macro} = {values.get(macro)}, doc {hits}")
        elif macro.startswith("MV_MEM_"):
            classified.add(macro)
            hits = [number for name, number in memories.items() if words_match(macro[7:], name)]
            report.check(len(hits) == 1 and values.get(macro) == hits[0], f"{build}: {macro} = {values.get(macro)}, doc {hits}")
    report.check(len(statistics) == 8 and sorted(statistics.values()) == list(range(8)), f"{build}: doc counter sets {statistics}")
    for name, constant in (("free list", "MemFreeList"), ("reference counts", "MemRefCount"), ("next pointers", "MemNextPtr")):
        report.check(memories.get(name) == package.get(constant), f"{build}: doc memory {name} = {memories.get(name)}, package {constant} = {package.get(constant)}")
    report.check(package.get("NumMems") == len(memories), f"{build}: package NumMems {package.get('NumMems')}, doc {len(memories)} memories")
    for macro in names:
        report.check(macro in classified, f"{build}: {macro} in {arguments.header} matches nothing in the document")

    # interrupt bits of the package
    for mask, description in registers["INT_STATUS"]["fields"]:
        hits = [name for name in package if name.startswith("Int") and name != "IntBits" and words_match(snake(name)[4:], description)]
        report.check(len(hits) == 1 and package[hits[0]] == low_bit(mask), f"{build}: INT_STATUS bit {low_bit(mask)} {description}: package {hits}")

    # field widths against the package
    for register, position, constant, relation in WIDTHS:
        if register not in registers:
            continue
        fields = registers[register]["fields"]
        chosen = fields if position is None else fields[position:position + 1]
        for mask, description in chosen:
            width = bin(mask).count("1")
            size = package.get(constant)
            good = size is not None and (width == size if relation == "eq" else width >= size)
            report.check(good, f"{build}: {register} field {mask:#x} is {width} bits, package {constant} = {size}",
                         key=f"regmap_width_{register}")
    report.check(doc["counter_bits"] - 32 == bin(registers["STAT_HIGH"]["fields"][0][0]).count("1"),
                 f"{build}: STAT_HIGH does not hold bits 47:32 of a {doc['counter_bits']}-bit counter")

    # testbench register constants
    for name in tb_constants:
        value = values.get(name)
        base = snake(name[1:])
        if base in registers:
            report.check(value == registers[base]["base"], f"{build}: tb {name} = {value:#x}, doc {registers[base]['base']:#x}")
        elif name == "kIdValue":
            report.check(value == registers["ID"]["reset"], f"{build}: tb {name} = {value:#x}")
        elif base.startswith("SET_"):
            hits = [number for counter, number in statistics.items() if words_match(base[4:], counter)]
            report.check(len(hits) == 1 and value == hits[0], f"{build}: tb {name} = {value}, doc {hits}")
        elif name == "kStatSets":
            report.check(value == len(statistics), f"{build}: tb {name} = {value}")
        elif base.startswith("MEM_"):
            hits = [number for memory, number in memories.items() if words_match(base[4:], memory)]
            report.check(len(hits) == 1 and value == hits[0], f"{build}: tb {name} = {value}, doc {hits}")
        elif name == "kMemories":
            report.check(value == len(memories), f"{build}: tb {name} = {value}")
        else:
            owners = [register for register in ("INT_STATUS", "INT_ENABLE") if base.startswith("INT_")] or \
                     [register for register in register_names if base.startswith(register + "_")][:1]
            field = base[4:] if base.startswith("INT_") else base[len(owners[0]) + 1:] if owners else ""
            doc_fields = [(mask, description) for register in owners for mask, description in registers[register]["fields"]]
            hits = [mask for mask, description in doc_fields if mask == value and
                    (words_match(field, description) or field == "ALL" and len(owners) == 2)]
            report.check(bool(hits), f"{build}: tb {name} = {value if value is None else hex(value)} is no doc field")
    for prefix, members in CONSTANT_REGISTERS.items():
        tb_masks = sorted(values.get(name, -1) for name in tb_constants if snake(name[1:]).startswith(prefix + "_")
                          and snake(name[1:]) not in registers)
        doc_masks = sorted(mask for member in members for mask, _ in registers[member]["fields"])
        report.check(tb_masks == doc_masks, f"{build}: tb {prefix} masks {[hex(m) for m in tb_masks]}, doc {[hex(m) for m in doc_masks]}")
    for register in sorted(set(registers) - {snake(name[1:]) for name in tb_constants}):
        report.fail(f"{build}: {register} has no address in {arguments.tb_header}")

    # testbench field helpers
    for name, parameters in tb_functions:
        if name.upper() in registers:
            register = registers[name.upper()]
            covered = []
            for parameter in parameters:
                field = matching_field(register, parameter)
                covered.append(field)
                label = f"{name}.{parameter}"
                report.check(field is not None and values.get(label) == field,
                             f"{build}: tb {name} puts {parameter} at {values.get(label, 0):#x}, doc {show(field)}")
            report.check(sorted(filter(None, covered)) == sorted(mask for mask, _ in register["fields"]),
                         f"{build}: tb {name} does not set every field of {name.upper()}")
            continue
        owners = [register for register in register_names if name.upper().startswith(register + "_")]
        if not owners:
            report.fail(f"{build}: tb {name} reads no documented register")
            continue
        field = matching_field(registers[owners[0]], name.upper()[len(owners[0]) + 1:])
        if field is None:
            report.fail(f"{build}: tb {name} reads no field of {owners[0]}")
            continue
        for mask, _ in registers[owners[0]]["fields"]:
            expected = field >> low_bit(field) if mask == field else 0
            report.check(values.get(f"{name}.{mask:x}") == expected, f"{build}: tb {name}({mask:#x}) = {values.get(f'{name}.{mask:x}')}, expected {expected:#x}")


CONSTANT_REGISTERS = {"CTRL": ["CTRL"], "STATUS": ["STATUS"], "INT": ["INT_STATUS", "INT_ENABLE"]}
REQUIRED = {"ID", "CTRL", "STATUS", "INT_STATUS", "INT_ENABLE", "STAT_HIGH"} | {entry[0] for entry in WIDTHS}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--doc", default=os.path.join(ROOT, "doc", "interface.rst"))
    parser.add_argument("--header", default=os.path.join(ROOT, "sw", "mv_regs.h"))
    parser.add_argument("--tb-header", default=os.path.join(ROOT, "dv", "tb", "regs.h"))
    parser.add_argument("--package", default=os.path.join(ROOT, "rtl", "pkg", "mv_pkg.sv"))
    parser.add_argument("--top", default=os.path.join(ROOT, "rtl", "top", "mv_switch.sv"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.txt"))
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "regmap"))
    parser.add_argument("--cc", default="gcc")
    parser.add_argument("--cxx", default="g++")
    arguments = parser.parse_args()
    arguments.header = os.path.abspath(arguments.header)
    arguments.tb_header = os.path.abspath(arguments.tb_header)

    report = Report(read_known(arguments.known))
    tables = list_tables(arguments.doc, report)
    text = open(arguments.doc).read()
    bits = re.search(r"Counters are (\d+) bits", text)
    if not bits:
        report.fail("doc: the counter width is not stated")
    builds = parse_builds(find_table(tables, ["parameter", *BUILDS], report), report)
    register_rows = find_table(tables, ["address", "name", "access", "reset", "fields"], report)
    doc = {
        "builds": builds,
        "registers": {build: parse_registers(register_rows, builds[build], report) for build in BUILDS},
        "statistics": parse_statistics(find_table(tables, ["set", "counter", "port field", "class field", "counts"], report), report),
        "memories": parse_memories(text, report),
        "counter_bits": int(bits.group(1)) if bits else None,
    }
    port_rows = find_table(tables, ["port", "direction", "width", "description"], report)
    for build in BUILDS:
        if not doc["registers"][build] or set(builds[build]) != set(BUILD_SYMBOLS):
            report.fail(f"{build}: the document tables are incomplete")
            continue
        package = package_constants(arguments.package, BUILDS[build])
        check_ports(build, port_rows, package, builds[build], arguments, report)
        check_build(build, doc, package, arguments, report)

    for key in sorted(key for key in report.known if key.startswith("regmap_") and key not in report.seen_keys):
        if report.failures:
            break
        print(f"NOTE  {key} is listed in known issues and now passes")
    print(f"regmap: {report.checks} checks, {report.known_failures} known failures, {report.failures} failed")
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
