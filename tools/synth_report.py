#!/usr/bin/env python3
"""Summary of a gatesyn run: multipliers, standard cells per unit, macros, slack."""

import argparse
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


def macro_names(paths):
    names = set()
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            names.update(re.findall(r"^\s*cell\s*\(\s*\"?(\w+)", handle.read(), re.M))
    if not names:
        raise ReportError("no macro cells found in the macro Liberty files")
    return names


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
    args = parser.parse_args()

    try:
        macros = macro_names(args.macro_libs.split())
        netlist = parse_modules(args.netlist)
        words = parse_modules(args.words)
        for modules, path in ((netlist, args.netlist), (words, args.words)):
            if args.top not in modules:
                raise ReportError(f"top module {args.top} not found in {path}")
        children = instance_names(args.netlist, args.top)
        period, estimate, ideal = parse_slack(args.log, args.slack)
    except (OSError, ReportError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    memo = {}
    all_leaves = leaf_counts(netlist, args.top, memo)
    macro_count = sum(count for cell, count in all_leaves.items() if cell in macros)
    std_cells = sum(count for cell, count in all_leaves.items() if cell not in macros)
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
    print(f"multipliers: {mults + stray} ({mults} {MULT_MODULE} instances, "
          f"{stray} other multiply operators), target exactly {MULT_TARGET}")
    for module, (_, assigns) in sorted(words.items()):
        found = sum(products(statement) for statement in assigns)
        if found and not is_mult(module):
            print(f"  {found} multiply operators in module {module}")
    print(f"standard cells outside macros: {std_cells}, target below {CELL_LIMIT}")
    print(f"macros: {macro_count}")
    print(f"worst setup slack: {estimate:.1f} ps at a period of {period:.0f} ps "
          f"(estimate of the layout), {ideal:.1f} ps with ideal clock and wires")

    missed = []
    if mults + stray != MULT_TARGET:
        missed.append("multiplier count")
    if std_cells >= CELL_LIMIT:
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
