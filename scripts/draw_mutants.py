#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Candidate lines of the unit RTL are split into control and datapath lines,
and each group is shuffled with shuf from a random stream fixed by the seed.
Half of the new rows come from each group. Every line gets the first
operator of the fixed list that applies to it, starting at an operator that
turns with the row number, so the operators are spread over the table. Rows
already in the table are never changed, and their lines are not drawn again.

Usage: draw_mutants.py --count 30 --seed 1 [--table dv/mutants/table.csv]
"""

import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys
import tempfile

FILE_LIST = "rtl/tio_obt.f"
EXCLUDED = {"rtl/tio_pkg.sv", "rtl/tio_obt.sv"}
EXCLUDED_DIRS = ("rtl/ram/",)
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

SKIPPED_LINE = re.compile(
    r"^\s*(//|module\b|endmodule\b|import\b|localparam\b|parameter\b|typedef\b|input\b|output\b|"
    r"logic\b|genvar\b|function\b|endfunction\b|always_ff\b|always_comb\b|end\b|begin\b|"
    r"endcase\b|default\s*:\s*begin|else\s*begin|\)|\.|`)")
ASSERTION_WORDS = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|"
                             r"disable\s+iff)\b|\$\w+|\|->|\|=>|##|\bfor\s*\(")
CONTROL_NAMES = re.compile(r"(valid|ready|_en\b|enable|state|busy|full|empty|ack|req|last|sel|grant|"
                           r"credit|ptr|count|pending|hit|stall|flush|init|done|start|fresh|drop)",
                           re.I)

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


def off_by_one(code):
    start = comparison_span(code)
    rest = masked(code)[start:]
    match = re.search(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", rest)
    if match and not re.search(r"<<|>>", rest[max(0, match.start() - 1):match.end() + 1]):
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        return code[:start + match.start()] + swap + code[start + match.end():]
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


def unit_files():
    files = []
    with open(FILE_LIST, encoding="utf-8") as handle:
        for raw in handle:
            path = raw.split("//")[0].split("#")[0].strip()
            if path and not path.startswith(("-", "+")) and path not in EXCLUDED \
                    and not path.startswith(EXCLUDED_DIRS):
                files.append(path)
    missing = [path for path in files if not os.path.isfile(path)]
    if missing:
        sys.exit("draw_mutants: missing unit files: " + " ".join(missing))
    return files


def candidates(files, taken):
    control, data = [], []
    for path in files:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        in_property = False
        for number, line in enumerate(lines, 1):
            if re.search(r"\b(property|sequence)\b", line) and not re.search(r"\bend(property|sequence)\b", line):
                in_property = True
            if re.search(r"\bend(property|sequence)\b", line):
                in_property = False
                continue
            if in_property or not line.strip() or SKIPPED_LINE.match(line) or ASSERTION_WORDS.search(line):
                continue
            if (path, number) in taken or mutate(line, 0)[0] is None:
                continue
            code = line.split("//")[0]
            is_control = re.search(r"\b(if|case|while)\b|==|!=|&&|\|\||\?|1'b[01]", code) or \
                CONTROL_NAMES.search(code.split("=")[0])
            (control if is_control else data).append(f"{path}:{number}")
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


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--count", type=int, required=True, help="rows to add, half of them control")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--files", nargs="*", help="unit files to draw from, all units if not given")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table, newline="", encoding="utf-8") as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)

    control, data = candidates(args.files or unit_files(), taken)
    want_control = (args.count + 1) // 2
    picks = [(item, "control") for item in shuffled(control, args.seed, "control")[:want_control]]
    picks += [(item, "data") for item in shuffled(data, args.seed, "data")[:args.count - len(picks)]]
    if len(picks) < args.count:
        sys.exit(f"draw_mutants: only {len(picks)} candidate lines for {args.count} rows")

    new_rows = []
    for item, kind in picks:
        path, number = item.rsplit(":", 1)
        with open(path, encoding="utf-8") as handle:
            line = handle.read().split("\n")[int(number) - 1]
        operator, new = mutate(line, next_id)
        new_rows.append({"id": f"M{next_id:03d}", "file": path, "line": number, "kind": kind,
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
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']} {row['operator']}: {row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
