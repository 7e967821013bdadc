#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

The units are the modules that the top level instantiates, each with the
modules below it that lie in the top level's own folder, so the memory
wrappers stay out. Candidate lines are split into control and datapath lines,
and every unit's two groups are shuffled with shuf from a random stream fixed
by the seed. Control rows are taken first, one unit at a time in a shuffled
unit order, and datapath rows continue the same rotation, so every unit gets a
share and half of the rows are control. Every line gets the first operator of
the fixed list that applies to it, starting at an operator that turns with the
row number. Rows already in the table are never changed, and their lines are
not drawn again.

Usage: draw_mutants.py --count 30 --seed 1 [--table dv/mutants/table.csv]
       draw_mutants.py --top tio_obb --prefix BM --table dv/mutants/obb_table.csv --count 24 --seed 1

A row whose line is gone leaves the table, and a later draw with --units and
--kind can replace it in the same unit and group.
"""

import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys
import tempfile

RTL_DIR = "rtl"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

SKIPPED_LINE = re.compile(
    r"^\s*(//|module\b|endmodule\b|import\b|localparam\b|parameter\b|typedef\b|input\b|output\b|"
    r"logic\b|genvar\b|function\b|endfunction\b|always_ff\b|always_comb\b|end\b|begin\b|"
    r"endcase\b|endgenerate\b|generate\b|default\s*:\s*begin|else\s*begin|\)|\.|`)")
ASSERTION_WORDS = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|"
                             r"disable\s+iff)\b|\$(past|rose|fell|stable|changed|sampled|isunknown|onehot0?|"
                             r"display|error|fatal|warning|info)\b|\|->|\|=>|##|\bfor\s*\(")
CONTROL_NAMES = re.compile(r"(valid|ready|_en\b|enable|state|busy|full|empty|ack|req|last|sel|grant|"
                           r"credit|ptr|count|pending|hit|stall|flush|init|done|start|fresh|drop)",
                           re.I)
DECISION = re.compile(r"\b(if|case|while)\b|==|!=|&&|\|\||\?|=\s*1'b[01]\s*;")
INSTANCE = re.compile(r"^\s*(tio_\w+)\s*(?:#\s*\(|\w+\s*\()", re.M)
ONE_BIT_DECL = re.compile(r"\b(?:logic|bit)\s+(?!\[|signed\b)(\w+(?:\s*,\s*\w+)*)\s*(?:\[[^\]]*\]\s*)*[;,)=]")

IDENT = r"[A-Za-z_][\w.]*(?:\[[^\]]*\])*"


def masked(code):
    """The line with bit selects and cast widths blanked out, at the same places.

    A fault there mostly changes a width and fails to build, so the operators
    that touch numbers and terms look only at the rest.
    """
    out = list(code)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth > 0:
            out[index] = "#"
    for match in re.finditer(r"\(([^()]*)\)'\(", code):
        out[match.start(1):match.end(1)] = "#" * (match.end(1) - match.start(1))
    return "".join(out)


def swap_equality(code):
    match = re.search(r"==|!=", code)
    if not match:
        return None
    new = "!=" if match.group() == "==" else "=="
    return code[:match.start()] + new + code[match.end():]


def swap_logical(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    new = "||" if match.group() == "&&" else "&&"
    return code[:match.start()] + new + code[match.end():]


def invert_condition(code):
    match = re.search(r"\b(if|while)\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                inner = code[match.end():index]
                return code[:match.end()] + "!(" + inner + ")" + code[index:]
    return None


def comparison_span(code):
    """Start of the part of a line in which < and > are comparisons."""
    match = re.match(r"\s*" + IDENT + r"\s*<=", code)
    return match.end() if match else 0


def comparison(code):
    """Match of the first relational operator of a line, or None."""
    start = comparison_span(code)
    rest = masked(code)[start:]
    match = re.search(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", rest)
    if match and not re.search(r"<<|>>", rest[max(0, match.start() - 1):match.end() + 1]):
        return start, match
    return None


def off_by_one(code):
    found = comparison(code)
    if found:
        start, match = found
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        return code[:start + match.start()] + swap + code[start + match.end():]
    start = comparison_span(code)
    rest = masked(code)[start:]
    match = re.search(r"([+-])\s*(\d+'[dh])?1\b", rest)
    if match:
        sign = "-" if match.group(1) == "+" else "+"
        return code[:start + match.start()] + sign + code[start + match.start() + 1:]
    return None


def flip_constant(code):
    match = re.search(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b", masked(code))
    if match:
        width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return code[:match.start()] + f"{width}'{base}{text}" + code[match.end():]
    match = re.search(r"'([01])\b", masked(code))
    if match:
        return code[:match.start()] + "'" + ("1" if match.group(1) == "0" else "0") + code[match.end():]
    return None


def drop_term(code):
    start = comparison_span(code)
    rest = masked(code)[start:]
    match = re.search(r"\s*(\|\||&&|\||&|\+|-)\s*(" + IDENT + r")(?=\s*[;)|&+\-])", rest)
    if not match or rest[:match.start()].rstrip().endswith(("(", "=", ",")):
        return None
    return code[:start + match.start()] + code[start + match.end():]


def swap_arithmetic(code):
    start = comparison_span(code)
    rest = masked(code)[start:]
    match = re.search(r"(?<=[\w\])])\s*([+-])\s*(?=[\w(])", rest)
    if not match:
        return None
    sign = "-" if match.group(1) == "+" else "+"
    return code[:start + match.start(1)] + sign + code[start + match.end(1):]


OPERATORS = [
    ("swap ==/!=", swap_equality),
    ("swap &&/||", swap_logical),
    ("invert condition", invert_condition),
    ("off by one", off_by_one),
    ("flip constant bit", flip_constant),
    ("drop term", drop_term),
    ("swap +/-", swap_arithmetic),
]


def mutate(line, start):
    """(operator name, new line) for the first operator from start that applies."""
    code, sep, comment = line.partition("//")
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(start + step) % len(OPERATORS)]
        new = operator(code)
        if new is not None and new != code:
            return name, new + sep + comment
    return None, None


def top_folder(top):
    """Folder under rtl/ that holds the top level's file."""
    for folder, _, files in sorted(os.walk(RTL_DIR)):
        if top + ".sv" in files:
            return folder
    sys.exit(f"draw_mutants: no file {top}.sv under {RTL_DIR}")


def unit_name(top, module):
    """tio_obb_levels is unit levels under tio_obb, tio_kernel is kernel under tio_obt."""
    for prefix in (top + "_", "tio_"):
        if module.startswith(prefix):
            return module[len(prefix):]
    return module


def units(top):
    """{unit name: files}, one unit per module that the top level instantiates."""
    folder = top_folder(top)

    def below(name, seen):
        path = os.path.join(folder, name + ".sv")
        if name in seen or not os.path.isfile(path):
            return []
        seen.add(name)
        with open(path, encoding="utf-8") as handle:
            children = INSTANCE.findall(handle.read())
        files = [path]
        for child in children:
            files += below(child, seen)
        return files

    top_path = os.path.join(folder, top + ".sv")
    with open(top_path, encoding="utf-8") as handle:
        tops = INSTANCE.findall(handle.read())
    if not tops:
        sys.exit(f"draw_mutants: no unit instance found in {top_path}")
    result = {}
    for name in tops:
        files = below(name, {top})
        if not files:
            sys.exit(f"draw_mutants: unit {name} has no file {os.path.join(folder, name + '.sv')}")
        result[unit_name(top, name)] = files
    return result


def row_number(row_id, prefix):
    number = row_id[len(prefix):]
    if not row_id.startswith(prefix) or not number.isdigit():
        sys.exit(f"draw_mutants: row {row_id} does not have the id prefix {prefix}")
    return int(number)


def one_bit_names(text):
    names = set()
    for match in ONE_BIT_DECL.finditer(text):
        names.update(name.strip() for name in match.group(1).split(","))
    return names


def elaboration_lines(lines):
    """Numbers of the lines inside functions that only size or shape the logic.

    Such a function returns an integer, or is called only from localparam
    lines and other such functions. A fault in one changes widths or the
    structure and mostly fails to build, or loops in elaboration.
    """
    bodies = {}
    for index, line in enumerate(lines):
        match = re.match(r"\s*function\s+(?:automatic\s+)?(.*?)(\w+)\s*\(", line)
        if not match:
            continue
        for last in range(index, len(lines)):
            if re.match(r"\s*endfunction\b", lines[last]):
                break
        bodies[match.group(2)] = (index + 1, last + 1, re.match(r"(int|integer)\b", match.group(1)) is not None)
    constant = {name for name, (_, _, integer) in bodies.items() if integer}
    changed = True
    while changed:
        changed = False
        for name, (first, last, _) in bodies.items():
            if name in constant:
                continue
            calls = [number for number, line in enumerate(lines, 1)
                     if re.search(r"\b" + name + r"\s*\(", line) and not first <= number <= last]
            inside = [number for number in calls
                      if re.match(r"\s*localparam\b", lines[number - 1])
                      or any(bodies[other][0] <= number <= bodies[other][1] for other in constant)]
            if calls and len(inside) == len(calls):
                constant.add(name)
                changed = True
    return {number for name in constant for number in range(bodies[name][0], bodies[name][1] + 1)}


def is_control(code, single_bits):
    if DECISION.search(code) or comparison(code):
        return True
    target = re.match(r"\s*(?:assign\s+)?(\w+)", code)
    left = code.split("=")[0]
    return bool(CONTROL_NAMES.search(left) or (target and target.group(1) in single_bits))


def candidates(files, taken):
    """Control and datapath lines of some files, as path:number."""
    control, data = [], []
    for path in files:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        single_bits = one_bit_names(text)
        skipped = elaboration_lines(text.split("\n"))
        in_property = False
        in_checks = 0
        for number, line in enumerate(text.split("\n"), 1):
            # Simulation-only checks are not design lines
            if re.match(r"\s*`ifn?def\b", line):
                in_checks += 1 if (in_checks or re.match(r"\s*`ifndef\s+SYNTHESIS\b", line)) else 0
                continue
            if re.match(r"\s*`endif\b", line) and in_checks:
                in_checks -= 1
                continue
            if re.search(r"^\s*(property|sequence)\b", line):
                in_property = True
            if re.search(r"\bend(property|sequence)\b", line):
                in_property = False
                continue
            if in_checks or in_property or number in skipped or not line.strip() or SKIPPED_LINE.match(line) \
                    or ASSERTION_WORDS.search(line):
                continue
            if (path, number) in taken or mutate(line, 0)[0] is None:
                continue
            code = line.split("//")[0]
            (control if is_control(code, single_bits) else data).append(f"{path}:{number}")
    return control, data


def shuffled(items, seed, label):
    """items in the order that shuf gives under a stream fixed by seed and label."""
    if not items:
        return []
    with tempfile.NamedTemporaryFile(delete=False) as source:
        for counter in range(1 << 14):
            source.write(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())
        source_name = source.name
    try:
        result = subprocess.run(["shuf", f"--random-source={source_name}"], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source_name)
    return result.stdout.split()


def rotate(order, pools, count, start):
    """count picks, one unit at a time from order[start], skipping units with no line left.

    Returns the picks as (unit, item) and the position to go on from.
    """
    picks = []
    position = start
    while len(picks) < count and any(pools[unit] for unit in order):
        unit = order[position % len(order)]
        position += 1
        if pools[unit]:
            picks.append((unit, pools[unit].pop(0)))
    return picks, position


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--count", type=int, required=True, help="rows to add, half of them control")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--top", default="tio_obt", help="top module, whose instances are the units")
    parser.add_argument("--prefix", default="M", help="id prefix of the table's rows")
    parser.add_argument("--units", nargs="*", help="units to draw from, all if not given")
    parser.add_argument("--kind", choices=("both", "control", "data"), default="both",
                        help="draw half of each group, or only one group")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table, newline="", encoding="utf-8") as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = 1 + max((row_number(row["id"], args.prefix) for row in rows), default=0)

    all_units = units(args.top)
    chosen = args.units or list(all_units)
    unknown = sorted(set(chosen) - set(all_units))
    if unknown:
        sys.exit("draw_mutants: unknown units " + " ".join(unknown) + "; units are " + " ".join(all_units))
    control, data = {}, {}
    for unit in chosen:
        lines = candidates(all_units[unit], taken)
        control[unit] = shuffled(lines[0], args.seed, f"{unit}:control")
        data[unit] = shuffled(lines[1], args.seed, f"{unit}:data")
    order = shuffled(sorted(chosen), args.seed, "units")

    want_control = {"both": (args.count + 1) // 2, "control": args.count, "data": 0}[args.kind]
    control_picks, position = rotate(order, control, want_control, 0)
    data_picks = []
    if args.kind != "control":
        data_picks, _ = rotate(order, data, args.count - len(control_picks), position)
    picks = [(unit, item, "control") for unit, item in control_picks]
    picks += [(unit, item, "data") for unit, item in data_picks]
    if len(picks) < args.count:
        sys.exit(f"draw_mutants: only {len(picks)} candidate lines for {args.count} rows")

    new_rows = []
    for unit, item, kind in picks:
        path, number = item.rsplit(":", 1)
        with open(path, encoding="utf-8") as handle:
            line = handle.read().split("\n")[int(number) - 1]
        operator, new = mutate(line, next_id)
        new_rows.append({"id": f"{args.prefix}{next_id:03d}", "unit": unit, "file": path, "line": number, "kind": kind,
                         "operator": operator, "old": line.strip(), "new": new.strip(), "test": "",
                         "waiver": ""})
        next_id += 1

    os.makedirs(os.path.dirname(args.table) or ".", exist_ok=True)
    write_header = not os.path.exists(args.table)
    with open(args.table, "a", newline="", encoding="utf-8") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS)
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['unit']:<12}{row['file']}:{row['line']} {row['kind']} {row['operator']}: "
              f"{row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
