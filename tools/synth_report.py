#!/usr/bin/env python3
"""Summary of a gatesyn run: multipliers, standard cells per unit, area, macro use, slack."""

import argparse
import gzip
import math
import re
import sys
from collections import Counter

MULT_MODULE = "tio_mult"
MULT_TARGET = 14
CELL_LIMIT = 50000

KEYWORDS = {
    "input", "output", "inout", "wire", "reg", "logic", "assign", "supply0",
    "supply1", "tri", "wand", "wor", "parameter", "localparam", "genvar",
}


class ReportError(Exception):
    pass


def strip_text(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)


def parse_modules(path):
    """Module name -> (Counter of instance types, list of assign statements)."""
    try:
        with open(path, encoding="utf-8") as handle:
            text = strip_text(handle.read())
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}") from error
    modules = {}
    for match in re.finditer(r"\bmodule\s+(\S+?)\s*[(;](.*?)\bendmodule\b", text, re.S):
        name, body = match.group(1), match.group(2)
        instances = Counter()
        assigns = []
        for statement in body.split(";"):
            statement = statement.strip()
            if not statement:
                continue
            words = statement.split()
            if words[0] == "assign":
                assigns.append(statement)
                continue
            if words[0] in KEYWORDS or words[0].startswith(")"):
                continue
            if len(words) >= 2 and "(" in statement:
                instances[words[0]] += 1
        modules[name] = (instances, assigns)
    if not modules:
        raise ReportError(f"no module found in {path}")
    return modules


def instance_names(path, top):
    """Instance name -> module type for the children of the top module."""
    with open(path, encoding="utf-8") as handle:
        text = strip_text(handle.read())
    match = re.search(r"\bmodule\s+" + re.escape(top) + r"\s*[(;](.*?)\bendmodule\b", text, re.S)
    if not match:
        raise ReportError(f"top module {top} not found in {path}")
    children = {}
    for statement in match.group(1).split(";"):
        words = statement.split()
        if len(words) >= 2 and words[0] not in KEYWORDS and "(" in statement:
            children[words[1].lstrip("\\")] = words[0]
    return children


def leaf_counts(modules, name, memo):
    """Counter of leaf cell types below one module, over all levels."""
    if name in memo:
        return memo[name]
    total = Counter()
    for cell, count in modules[name][0].items():
        if cell in modules:
            for leaf, leaf_count in leaf_counts(modules, cell, memo).items():
                total[leaf] += leaf_count * count
        else:
            total[cell] += count
    memo[name] = total
    return total


def is_mult(module):
    return re.fullmatch(re.escape(MULT_MODULE) + r"((\$\w+)+|__\w+)?", module) is not None


def mult_instances(modules, name, memo):
    if name in memo:
        return memo[name]
    total = 0
    for cell, count in modules[name][0].items():
        if is_mult(cell):
            total += count
        elif cell in modules:
            total += count * mult_instances(modules, cell, memo)
    memo[name] = total
    return total


# A product of two signals. Scaling by a constant, as in the index of a
# part-select, is wiring or a shift and is not counted.
MULTIPLY = re.compile(r"(?<![*(])\*(?![*)])")
LITERAL = re.compile(r"^\(*(\d+'[sS]?[bodhBODH][0-9a-fA-F_xzXZ]+|\d+)\)*$")


def products(statement):
    count = 0
    for match in MULTIPLY.finditer(statement):
        left = statement[:match.start()].split()
        right = statement[match.end():].split()
        if not left or not right:
            continue
        if LITERAL.match(left[-1]) or LITERAL.match(right[0].rstrip("+:]-")):
            continue
        count += 1
    return count


def stray_products(modules, name, memo):
    """Multiply operators outside the multiplier module, over all levels."""
    if name in memo:
        return memo[name]
    if is_mult(name):
        memo[name] = 0
        return 0
    total = sum(products(statement) for statement in modules[name][1])
    for cell, count in modules[name][0].items():
        if cell in modules:
            total += count * stray_products(modules, cell, memo)
    memo[name] = total
    return total


def read_liberty(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt", encoding="utf-8", errors="replace") as handle:
        return handle.read()


def cell_areas(paths):
    """Cell name -> area in um2, from Liberty files."""
    areas = {}
    for path in paths:
        text = read_liberty(path)
        for match in re.finditer(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{\s*area\s*:\s*([\d.]+)", text, re.M):
            areas[match.group(1)] = float(match.group(2))
    if not areas:
        raise ReportError("no cell areas found in " + " ".join(paths))
    return areas


class Shape:
    """Words, bits and the read data and address buses of a macro."""

    def __init__(self, name, text):
        self.name = name
        memory = re.search(r"address_width\s*:\s*(\d+)\s*;\s*word_width\s*:\s*(\d+)", text)
        if not memory:
            raise ReportError(f"macro {name} has no memory group")
        self.address_bits = int(memory.group(1))
        self.words = 2 ** self.address_bits
        self.bits = int(memory.group(2))
        buses = re.findall(r"^\s*bus\s*\(\s*(\w+)\s*\)\s*\{\s*bus_type\s*:\s*\w+\s*;\s*direction\s*:\s*(\w+)",
                           text, re.M)
        self.outputs = [bus for bus, direction in buses if direction == "output"]
        self.addresses = [bus for bus, direction in buses if direction == "input" and "addr" in bus]
        if not self.outputs or not self.addresses:
            raise ReportError(f"macro {name}: read data or address bus not found")


def macro_shapes(paths):
    shapes = {}
    for path in paths:
        text = read_liberty(path)
        starts = [match for match in re.finditer(r"^cell\s*\(\s*\"?(\w+)", text, re.M)]
        for index, match in enumerate(starts):
            end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
            shapes[match.group(1)] = Shape(match.group(1), text[match.start():end])
    if not shapes:
        raise ReportError("no macro cells found in the macro Liberty files")
    return shapes


def split_list(text):
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        text = text[1:-1]
    return [part.strip() for part in text.split(",")] if text.strip() else []


def macro_use(path, shapes):
    """Module name -> list of (macro kind, instance, read bits, used words) of its own macros."""
    with open(path, encoding="utf-8") as handle:
        text = strip_text(handle.read())
    uses = {}
    for match in re.finditer(r"\bmodule\s+(\S+?)\s*\((.*?)\)\s*;(.*?)\bendmodule\b", text, re.S):
        name, header, body = match.group(1), match.group(2), match.group(3)
        ports = {word.strip() for word in header.replace("\n", " ").split(",")}
        statements = [statement for statement in body.split(";")
                      if statement.split() and statement.split()[0] not in KEYWORDS - {"assign"}]
        readers = Counter()
        for statement in statements:
            for token in re.findall(r"\\\S+|[\w$]+(?:\[\d+\])?", statement):
                readers[token] += 1
        found = []
        for statement in statements:
            words = statement.split()
            if words[0] not in shapes:
                continue
            shape = shapes[words[0]]
            pins = dict(re.findall(r"\.(\w+)\s*\(([^()]*)\)", statement))
            read = 0
            for bus in shape.outputs:
                for net in split_list(pins.get(bus, "")):
                    net = net.split()[0] if net else net
                    if net and (readers[net] > 1 or net in ports or net.split("[")[0] in ports):
                        read += 1
            moving = 0
            for bus in shape.addresses:
                nets = split_list(pins.get(bus, ""))
                moving = max(moving, sum(1 for net in nets if net and not re.match(r"^\d*'[bh]", net)))
            found.append((words[0], f"{name} {words[1].lstrip(chr(92))}", read, min(shape.words, 2 ** moving)))
        uses[name] = found
    return uses


def macro_totals(modules, uses, name, memo):
    """Macro instances below one module, over all levels, as (kind, instance, read bits, used words)."""
    if name in memo:
        return memo[name]
    found = list(uses.get(name, []))
    for cell, count in modules[name][0].items():
        if cell in modules:
            found += macro_totals(modules, uses, cell, memo) * count
    memo[name] = found
    return found


def parse_slack(log_path, slack_path):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        log = handle.read()
    match = re.search(r"\[FLOW-040\].*?the clock of ([\d.]+) ps is (met with|missed by) ([\d.]+) ps", log)
    if not match:
        raise ReportError(f"no clock result (FLOW-040) in {log_path}")
    period = float(match.group(1))
    estimate = float(match.group(3)) * (1 if match.group(2) == "met with" else -1)
    with open(slack_path, encoding="utf-8") as handle:
        found = re.search(r"worst slack\s+(-?[\d.]+)", handle.read())
    if not found:
        raise ReportError(f"no worst slack in {slack_path}")
    return period, estimate, float(found.group(1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--words", required=True, help="word-level dump of the same run")
    parser.add_argument("--log", required=True)
    parser.add_argument("--slack", required=True)
    parser.add_argument("--macro-libs", required=True, help="Liberty files of the macros, blank separated")
    parser.add_argument("--std-libs", required=True, help="Liberty files of the standard cells, blank separated")
    parser.add_argument("--multipliers", type=int, default=MULT_TARGET,
                        help="exact multiplier count to meet, -1 for none")
    parser.add_argument("--cell-limit", type=int, default=CELL_LIMIT,
                        help="standard cells outside the macros must stay below this")
    args = parser.parse_args()

    try:
        shapes = macro_shapes(args.macro_libs.split())
        macros = set(shapes)
        areas = cell_areas(args.std_libs.split() + args.macro_libs.split())
        netlist = parse_modules(args.netlist)
        words = parse_modules(args.words)
        for modules, path in ((netlist, args.netlist), (words, args.words)):
            if args.top not in modules:
                raise ReportError(f"top module {args.top} not found in {path}")
        children = instance_names(args.netlist, args.top)
        period, estimate, unbuffered = parse_slack(args.log, args.slack)
        uses = macro_use(args.netlist, shapes)
    except (OSError, ReportError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    memo = {}
    all_leaves = leaf_counts(netlist, args.top, memo)
    macro_count = sum(count for cell, count in all_leaves.items() if cell in macros)
    std_cells = sum(count for cell, count in all_leaves.items() if cell not in macros)
    unknown = sorted(cell for cell in all_leaves if cell not in areas)
    if unknown:
        print(f"synth report: no area for cells {' '.join(unknown[:5])}", file=sys.stderr)
        return 1
    std_area = sum(count * areas[cell] for cell, count in all_leaves.items() if cell not in macros)
    macro_area = sum(count * areas[cell] for cell, count in all_leaves.items() if cell in macros)
    placed = macro_totals(netlist, uses, args.top, {})
    if len(placed) != macro_count:
        print(f"synth report: {len(placed)} macro connections read for {macro_count} macros", file=sys.stderr)
        return 1
    mults = mult_instances(netlist, args.top, {})
    stray = stray_products(words, args.top, {})

    print(f"Synthesis of {args.top}")
    print()
    print(f"{'unit':<16}{'module':<24}{'cells':>10}{'macros':>8}{'multipliers':>13}")
    units_total = 0
    for instance, module in sorted(children.items()):
        if module not in netlist:
            continue
        leaves = leaf_counts(netlist, module, memo)
        cells = sum(count for cell, count in leaves.items() if cell not in macros)
        unit_macros = sum(count for cell, count in leaves.items() if cell in macros)
        unit_mults = 1 if is_mult(module) else mult_instances(netlist, module, {})
        units_total += cells
        print(f"{instance:<16}{module:<24}{cells:>10}{unit_macros:>8}{unit_mults:>13}")
    glue = std_cells - units_total
    print(f"{'(top level)':<16}{args.top:<24}{glue:>10}")
    print()
    target = f"target exactly {args.multipliers}" if args.multipliers >= 0 else "no target"
    print(f"multipliers: {mults + stray} ({mults} {MULT_MODULE} instances, "
          f"{stray} other multiply operators), {target}")
    for module, (_, assigns) in sorted(words.items()):
        found = sum(products(statement) for statement in assigns)
        if found and not is_mult(module):
            print(f"  {found} multiply operators in module {module}")
    print(f"standard cells outside macros: {std_cells}, target below {args.cell_limit}")
    print(f"macros: {macro_count}")
    print(f"area: {std_area:.1f} um2 of standard cells, {macro_area:.1f} um2 of macros, "
          f"{std_area + macro_area:.1f} um2 in all")
    print()
    print("Macro use, where a used bit is a read data bit that logic reads in a word that the address reaches")
    print(f"{'macro':<22}{'count':>6}{'shape':>10}{'area um2':>10}{'used bits':>11}{'of bits':>10}{'used':>7}"
          f"   least used")
    for kind in sorted({entry[0] for entry in placed}):
        entries = [entry for entry in placed if entry[0] == kind]
        shape = shapes[kind]
        total = len(entries) * shape.words * shape.bits
        used = sum(read * words for _, _, read, words in entries)
        least = min(entries, key=lambda entry: entry[2] * entry[3])
        print(f"{kind:<22}{len(entries):>6}{f'{shape.words}x{shape.bits}':>10}{len(entries) * areas[kind]:>10.1f}"
              f"{used:>11}{total:>10}{100.0 * used / total:>6.0f}%   {least[1]} "
              f"({least[2]} of {shape.bits} columns, {least[3]} of {shape.words} words)")
    print()
    # The second figure times the netlist as written, in which a large
    # fan-out can still hang on one small cell, so it says little about layout.
    print(f"worst setup slack: {estimate:.1f} ps at a period of {period:.0f} ps "
          f"(estimate of the layout), {unbuffered:.1f} ps in the written netlist "
          f"before the fan-out buffering of layout")

    missed = []
    if args.multipliers >= 0 and mults + stray != args.multipliers:
        missed.append("multiplier count")
    if std_cells >= args.cell_limit:
        missed.append("standard cells")
    if estimate < 0:
        missed.append("setup slack")
    if missed:
        print("missed: " + ", ".join(missed))
        return 2
    print("all targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
