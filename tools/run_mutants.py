#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the project and runs its test.

A mutant is killed when its test fails in the simulator, including by the
testbench's cycle watchdog. A build error, a wall-clock time-out, a line that
no longer holds the old text and a row without a test are no kill. Each named
test must pass on the unchanged copy first, or its mutants are not judged.
Survivors with a reason in the waiver column count as waived, at most two.

A row whose test is eqy is an equivalent mutant. Its proof, proofs/ID.eqy next
to the table, runs with the unchanged copy as gold/ and the mutant as gate/
and must pass.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

MAX_WAIVED = 2
RUNNER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "run_tests.py")
COPY_IGNORE = shutil.ignore_patterns(".git", "build")
PROOF = "eqy"
PROOF_TIMEOUT = 900


def copy_project(root, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    shutil.copytree(root, folder, ignore=COPY_IGNORE)


def run_test(folder, test, args):
    """(outcome, detail) of one test in a project copy: pass, fail, build, timeout or error."""
    command = [sys.executable, RUNNER, "--list", args.list, "--known", os.devnull, "--verilator-list", os.devnull,
               "--simulator", "poppy", "--build", "build/test", "-j", "1", "--only", test]
    result = subprocess.run(command, cwd=folder, capture_output=True, text=True, stdin=subprocess.DEVNULL,
                            check=False)
    for line in result.stdout.splitlines():
        words = line.split()
        if len(words) >= 2 and words[1] == test:
            if words[0] == "PASS":
                return "pass", ""
            detail = line.split(" s  ", 1)[-1]
            if "build error" in detail:
                return "build", detail
            if "wall-clock time-out" in detail:
                return "timeout", detail
            return "fail", detail
    return "error", (result.stderr.strip() or result.stdout.strip())[-200:]


def apply_mutant(folder, row):
    """Line number the mutant went to, or None when its old text is gone.

    Edits above a line move it, so the old text is looked for at its own line
    first and then anywhere in the file, where it must occur exactly once.
    """
    path = os.path.join(folder, row["file"])
    if not os.path.isfile(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    old = row["old"].strip()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != old:
        matches = [number for number, line in enumerate(lines) if line.strip() == old]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = re.match(r"\s*", lines[index]).group()
    lines[index] = indent + row["new"].strip()
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


def prove(row, args, root, clean):
    """(result, detail) of the equivalence proof of one mutant."""
    mutant_id = row["id"]
    proof = os.path.join(os.path.dirname(args.table), "proofs", mutant_id + ".eqy")
    if not os.path.isfile(os.path.join(clean, proof)):
        return "no test", f"{proof} does not exist"
    folder = os.path.join(args.build, mutant_id)
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    copy_project(root, os.path.join(folder, "gate"))
    line = apply_mutant(os.path.join(folder, "gate"), row)
    if line is None:
        return "line gone", f"{row['file']}:{row['line']} no longer reads as the old text"
    os.symlink(clean, os.path.join(folder, "gold"))
    command = [PROOF, "-j", "1", "-f", os.path.join("gold", proof), "-d", "work"]
    with open(os.path.join(folder, "eqy.log"), "w", encoding="utf-8") as log:
        try:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=PROOF_TIMEOUT, check=False).returncode
        except subprocess.TimeoutExpired:
            return "time-out", f"proof ran past {PROOF_TIMEOUT} s"
    shutil.rmtree(os.path.join(folder, "gate", "rtl"), ignore_errors=True)
    detail = f"({os.path.relpath(os.path.join(folder, 'eqy.log'), args.build)})"
    return ("proved", "") if code == 0 else ("not proved", f"{PROOF} exit code {code} {detail}")


def judge(row, args, root, baseline, clean):
    mutant_id = row["id"]
    test = row["test"].strip()
    if not test:
        return "no test", "no test named"
    if test == PROOF:
        return prove(row, args, root, clean)
    if baseline.get(test) != "pass":
        return "not judged", f"{test} fails without the mutant"
    folder = os.path.join(args.build, mutant_id)
    copy_project(root, folder)
    line = apply_mutant(folder, row)
    if line is None:
        return "line gone", f"{row['file']}:{row['line']} no longer reads as the old text"
    outcome, detail = run_test(folder, test, args)
    if line != int(row["line"]):
        detail = f"(line moved to {line}) {detail}".strip()
    shutil.rmtree(os.path.join(folder, "rtl"), ignore_errors=True)
    if outcome == "fail":
        return "killed", detail
    if outcome == "pass":
        return ("waived", row["waiver"].strip()) if row.get("waiver", "").strip() else ("survived", "")
    if outcome == "build":
        return "build error", detail
    if outcome == "timeout":
        return "time-out", detail
    return "not judged", detail


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--results", help="results file, results.csv in the build folder if not given")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    args = parser.parse_args()
    start = time.monotonic()
    root = os.getcwd()
    args.build = os.path.abspath(args.build)

    if not os.path.isfile(args.table):
        print(f"run_mutants: table {args.table} does not exist", file=sys.stderr)
        return 1
    with open(args.table, newline="", encoding="utf-8") as handle:
        rows = list(csv.DictReader(handle))
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("run_mutants: no mutants to run", file=sys.stderr)
        return 1

    # Each named test on the unchanged project
    os.makedirs(args.build, exist_ok=True)
    tests = sorted({row["test"].strip() for row in rows if row["test"].strip() not in ("", PROOF)})
    baseline = {}
    clean = os.path.join(args.build, "clean")
    copy_project(root, clean)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, (outcome, detail) in zip(tests, pool.map(lambda name: run_test(clean, name, args), tests)):
            baseline[test] = outcome
            if outcome != "pass":
                print(f"baseline {test}: {outcome} {detail}")

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: judge(row, args, root, baseline, clean), rows))

    counts = {}
    with open(args.results or os.path.join(args.build, "results.csv"), "w", newline="", encoding="utf-8") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "file", "line", "test", "result", "detail"])
        for row, (result, detail) in zip(rows, results):
            counts[result] = counts.get(result, 0) + 1
            writer.writerow([row["id"], row["file"], row["line"], row["test"], result, detail])
            print(f"{row['id']:<6}{result:<12}{row['test'] or '-':<24}{row['file']}:{row['line']}  {detail}")

    order = ["killed", "proved", "waived", "survived", "not proved", "build error", "time-out", "line gone",
             "no test", "not judged"]
    print(", ".join(f"{counts[name]} {name}" for name in order if name in counts)
          + f" in {time.monotonic() - start:.0f} s")
    bad = sum(counts.get(name, 0) for name in order[3:])
    return 1 if bad or counts.get("waived", 0) > MAX_WAIVED else 0


if __name__ == "__main__":
    sys.exit(main())
