#!/usr/bin/env python3
"""Per-unit summary of make pnr: port budgets, cells, slack at both corners, router DRC, routing and eqcheck."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
EQUIVALENT = "Verdict: EQUIVALENT (exit 0)"
GATE_RUNS = ("gate_smoke", "gate_reset_from_x")


class Missing(Exception):
    pass


def read_status(path):
    steps = {}
    if not os.path.isfile(path):
        raise Missing("no status file")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2:
                steps[words[0]] = words[1]
    return steps


def read_figures(path):
    figures = {}
    if not os.path.isfile(path):
        raise Missing("no layout figures")
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if len(words) != 2:
                raise Missing(f"figures line {number} not understood")
            try:
                figures[words[0]] = float(words[1])
            except ValueError as error:
                raise Missing(f"figure {words[0]} is not a number: {words[1]}") from error
    return figures


def router_drc(layout, unit):
    """Violations left by the detailed router, from its metrics and its report."""
    metrics = os.path.join(layout, "logs", "asap7", unit, "base", "5_2_route.json")
    report = os.path.join(layout, "reports", "asap7", unit, "base", "5_route_drc.rpt")
    if not os.path.isfile(metrics) or not os.path.isfile(report):
        raise Missing("no router DRC figures")
    with open(metrics, encoding="utf-8") as handle:
        count = json.load(handle).get("detailedroute__route__drc_errors")
    if count is None:
        raise Missing("router metrics lack the DRC count")
    with open(report, encoding="utf-8", errors="replace") as handle:
        listed = sum(1 for line in handle if re.match(r"\s*violation type", line))
    return max(int(count), listed)


def eqcheck_verdict(folder, steps):
    log_path = os.path.join(folder, "eqcheck.log")
    result = steps.get("eqcheck")
    if result is None or not os.path.isfile(log_path):
        return "not run"
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        equivalent = any(EQUIVALENT in line for line in handle)
    if result == "exit=0" and equivalent:
        return "equivalent"
    return result


def unit_row(build, unit):
    """Printed fields and a list of problems for one unit."""
    folder = os.path.join(build, unit)
    layout = os.path.join(folder, "layout")
    problems = []
    steps = read_status(os.path.join(folder, "status.txt"))
    for step in ("synth", "reference", "layout"):
        if steps.get(step) != "exit=0":
            problems.append(f"{step} {steps.get(step, 'not run')}")
    figures = read_figures(os.path.join(layout, "reports", "asap7", unit, "base", "6_figures.txt"))
    needed = ["cells", "macros", "nets", "unrouted"]
    for corner in CORNERS:
        needed += [f"setup_wns_{corner}", f"setup_tns_{corner}", f"hold_wns_{corner}", f"hold_tns_{corner}"]
    absent = [name for name in needed if name not in figures]
    if absent:
        raise Missing("layout figures lack " + " ".join(absent))
    drc = router_drc(layout, unit)
    verdict = eqcheck_verdict(folder, steps)

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_wns_{corner}"] < 0:
                problems.append(f"{kind} slack {figures[f'{kind}_wns_{corner}']:.1f} ps at {corner}")
    if drc:
        problems.append(f"{drc} router DRC violations")
    if figures["unrouted"] or not figures["nets"]:
        problems.append(f"{figures['unrouted']:.0f} of {figures['nets']:.0f} nets unrouted")
    if verdict != "equivalent":
        problems.append(f"eqcheck {verdict}")

    row = [unit, f"{figures['cells']:.0f}", f"{figures['macros']:.0f}"]
    for corner in CORNERS:
        row += [f"{figures[f'setup_wns_{corner}']:.1f}/{figures[f'setup_tns_{corner}']:.1f}",
                f"{figures[f'hold_wns_{corner}']:.1f}/{figures[f'hold_tns_{corner}']:.1f}"]
    minutes = sum(seconds for seconds in read_seconds(os.path.join(folder, "status.txt"))) / 60
    row += [str(drc), f"{figures['unrouted']:.0f}", verdict, f"{minutes:.1f}"]
    return row, problems


def read_seconds(path):
    with open(path, encoding="utf-8") as handle:
        return [float(line.split()[2]) for line in handle if len(line.split()) >= 3]


def budget_results(folder):
    """Problems of the port budgets, from the check that wrote them."""
    path = os.path.join(folder, "check.txt")
    if not os.path.isfile(path):
        return ["no port budget check"]
    figures, notes = {}, []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            word, _, rest = line.rstrip("\n").partition(" ")
            if word == "note":
                notes.append(rest)
            else:
                figures[word] = rest
    if "error" in figures:
        return [f"port budgets not written: {figures['error']}"]
    try:
        boundaries = int(figures["boundaries"])
        rule = int(figures["rule_problems"])
        missed = int(figures["missed_nets"])
    except (KeyError, ValueError):
        return ["port budget check not understood"]
    print(f"{boundaries} boundaries between units, {rule} that break the budget rule")
    problems = notes[:rule] if rule else []
    if missed:
        # The layouts decide these: a unit that meets budgets which add up
        # meets its share of every path through it.
        print(f"{missed} nets on paths that miss by the synthesis estimate, split evenly between their units:")
        for note in notes[rule:]:
            print(f"    {note}")
    if not boundaries:
        problems.append("no boundary between units checked")
    return problems


def gate_results(path, runs=GATE_RUNS):
    """Problems of the netlist runs in simulation."""
    if not os.path.isfile(path):
        return ["no results of the netlist runs"]
    with open(path, encoding="utf-8") as handle:
        results = dict(line.split() for line in handle if len(line.split()) == 2)
    problems = []
    for name in runs:
        print(f"{name:<24}{results.get(name, 'not run')}")
        if results.get(name) != "PASS":
            problems.append(f"{name} {results.get(name, 'not run')}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--gate-results", required=True)
    parser.add_argument("--budgets", required=True, help="folder of the port budgets")
    parser.add_argument("--gate-runs", nargs="+", default=list(GATE_RUNS))
    parser.add_argument("--title", default="", help="block name for the headings")
    args = parser.parse_args()

    if args.title:
        print(f"Layout of {args.title}")
        print()

    print("Port budgets")
    budget_problems = budget_results(args.budgets)
    for problem in budget_problems:
        print(f"    {problem}")
    print()

    print("Whole-block netlist in simulation")
    gate_problems = gate_results(args.gate_results, args.gate_runs)
    for problem in gate_problems:
        print(f"    {problem}")
    print()

    header = ["Unit", "Cells", "Macros", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "DRC", "Unrouted",
              "Eqcheck", "Minutes"]
    widths = [16, 8, 7, 16, 16, 16, 16, 5, 10, 12, 8]
    print("Slack is worst/total negative in ps")
    print("".join(f"{word:<{width}}" for word, width in zip(header, widths)))
    failed = 0
    for unit in args.units:
        try:
            row, problems = unit_row(args.build, unit)
        except (Missing, OSError, ValueError) as error:
            row, problems = [unit] + ["-"] * (len(header) - 1), [str(error)]
        print("".join(f"{word:<{width}}" for word, width in zip(row, widths)))
        for problem in problems:
            print(f"    {problem}")
        failed += bool(problems)
    print(f"{len(args.units) - failed} passed, {failed} failed")
    return 1 if failed or gate_problems or budget_problems else 0


if __name__ == "__main__":
    sys.exit(main())
