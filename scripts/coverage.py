#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL over the top-level tests, and the testbench's cover points."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time

BUILD_TIMEOUT = 1800
PASS_LINE = "TEST PASSED"
FAIL_MARKS = ("ERROR", "FATAL", "%Error", "%Fatal")
C_SUFFIXES = (".c", ".cc", ".cpp")


# The test list is read as the test runner reads it
sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tools"))
from run_tests import ListError, parse_list  # noqa: E402


class CoverageError(Exception):
    pass


def read_lines(path):
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip()
            if text:
                yield number, text


def read_tests(path, filelist, top):
    """Tests of the list that run the top-level testbench, the long ones first."""
    try:
        tests = [test for test in parse_list(path) if test.filelist == filelist and test.top == top]
    except ListError as error:
        raise CoverageError(str(error)) from error
    if not tests:
        raise CoverageError(f"no test in {path} runs {filelist} with top {top}")
    return sorted(tests, key=lambda test: not test.long_run)


def read_known(path):
    if not os.path.exists(path):
        return set()
    return {text.split()[0] for _, text in read_lines(path)}


def expand_filelist(path, seen=None):
    seen = set() if seen is None else seen
    if path in seen:
        raise CoverageError(f"file list {path} includes itself")
    seen.add(path)
    if not os.path.isfile(path):
        raise CoverageError(f"file list {path} does not exist")
    with open(path, encoding="utf-8") as handle:
        text = re.sub(r"//[^\n]*|#[^\n]*", "", handle.read())
    words = shlex.split(text)
    out = []
    index = 0
    while index < len(words):
        if words[index] in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if words[index] == "-F":
                nested = os.path.join(os.path.dirname(path), nested)
            out.extend(expand_filelist(nested, seen))
            index += 2
            continue
        out.append(words[index])
        index += 1
    return out


def run_logged(command, log_path, timeout):
    """Exit code, or None after a time-out."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def build(args):
    folder = os.path.abspath(os.path.join(args.build, "obj"))
    os.makedirs(folder, exist_ok=True)
    include = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True,
                             check=True).stdout.strip()
    sources = []
    for word in expand_filelist(args.filelist):
        if not word.endswith(C_SUFFIXES):
            sources.append(word)
            continue
        # C sources are built apart, so that they need no C++ linkage guards
        target = os.path.join(folder, os.path.basename(word) + ".o")
        compiler = "gcc" if word.endswith(".c") else "g++"
        command = [compiler, "-c", "-O2", "-fPIC", "-I" + os.path.join(include, "include", "vltstd"), word,
                   "-o", target]
        if run_logged(command, target + ".log", BUILD_TIMEOUT) != 0:
            raise CoverageError(f"C build of {word} failed, see {target}.log")
        sources.append(target)
    flat_list = os.path.join(folder, "files.f")
    with open(flat_list, "w", encoding="utf-8") as handle:
        handle.write("\n".join(sources) + "\n")
    log_path = os.path.join(args.build, "build.log")

    # Verilator gives no scope to a package that holds only parameters, types and functions, and
    # then never registers the coverage points of its functions. Public parameters give every
    # package a scope, so that these functions are measured like module code.
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique",
               "--coverage-line", "--coverage-user", "--public-params", "--top-module", args.top,
               "-Mdir", folder, "-o", "sim", "-j", str(args.jobs), "-f", flat_list]
    code = run_logged(command, log_path, BUILD_TIMEOUT)
    if code != 0:
        raise CoverageError(f"testbench build {'timed out' if code is None else 'failed'}, see {log_path}")
    return os.path.join(folder, "sim")


def judge(log_path, code):
    if code is None:
        return "wall-clock time-out"
    passed = False
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        for line in handle.readlines()[1:]:
            if PASS_LINE in line:
                passed = True
            if any(mark in line for mark in FAIL_MARKS):
                return "error line: " + line.strip()[:100]
    if code != 0:
        return f"exit code {code}"
    if not passed:
        return f"no {PASS_LINE} line"
    return None


def run_test(args, binary, test):
    data = os.path.abspath(os.path.join(args.build, "data", test.name + ".dat"))
    log_path = os.path.join(args.build, "logs", test.name + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = [binary, f"+verilator+seed+{test.seed}", f"+seed={test.seed}",
               f"+verilator+coverage+file+{data}"]
    if test.random_module:
        command.append("+verilator+rand+reset+2")
    command += test.plusargs
    start = time.monotonic()
    reason = judge(log_path, run_logged(command, log_path, test.timeout))
    if reason is None and not os.path.exists(data):
        reason = "no coverage data written"
    return test.name, reason, time.monotonic() - start, data


def parse_points(path):
    """Coverage points of a Verilator data file, as dictionaries of their keys plus the count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\s*", line)
            if not match:
                raise CoverageError(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        raise CoverageError(f"no coverage points in {path}")
    return points


def point_lines(point):
    """Source lines that a line point stands for."""
    span = point.get("S")
    if not span:
        return {int(point["l"])}
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def function_lines(source, name):
    """First and last line of a function in a source file."""
    try:
        with open(source, encoding="utf-8") as handle:
            text = handle.read().split("\n")
    except OSError as error:
        raise CoverageError(f"cannot read {source}: {error}") from error
    for index, line in enumerate(text):
        if re.search(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(", line):
            for last in range(index, len(text)):
                if re.search(r"\bendfunction\b", text[last]):
                    return index + 1, last + 1
    raise CoverageError(f"function {name} not found in {source}")


def read_exclusions(path):
    """(path, first line, last line, reason, list line) for each line of the exclusion file.

    A line reads file:line, file:first-last, file function:NAME, file all or folder/ all, then the
    reason. A whole file or folder has None for its lines.
    """
    exclusions = []
    if not os.path.exists(path):
        raise CoverageError(f"exclusion file {path} does not exist")
    for number, text in read_lines(path):
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)", text)
        if match:
            first = int(match.group(2))
            exclusions.append((os.path.normpath(match.group(1)), first, int(match.group(3) or first),
                               match.group(4), number))
            continue
        match = re.fullmatch(r"(\S+)\s+function:(\w+)\s+(\S.*)", text)
        if match:
            first, last = function_lines(match.group(1), match.group(2))
            exclusions.append((os.path.normpath(match.group(1)), first, last, match.group(3), number))
            continue
        match = re.fullmatch(r"(\S+)\s+all\s+(\S.*)", text)
        if not match:
            raise CoverageError(f"{path}:{number}: expected file:line[-line], file function:NAME, file all "
                                "or folder/ all, and a reason")
        target = match.group(1)
        folder = target.endswith("/")
        if not (os.path.isdir(target) if folder else os.path.isfile(target)):
            kind = "folder" if folder else "file (a folder ends in /)"
            raise CoverageError(f"{path}:{number}: no {kind} {target}")
        exclusions.append((os.path.normpath(target) + (os.sep if folder else ""), None, None,
                           match.group(2), number))
    return exclusions


def excludes(entry, source, line):
    target, first, last = entry[:3]
    if first is None:
        return source.startswith(target) if target.endswith(os.sep) else source == target
    return source == target and first <= line <= last


def measured(path, args):
    path = os.path.normpath(path)
    return path.startswith(os.path.normpath(args.rtl) + os.sep) and path.endswith(".sv")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_report(points, args):
    """Prints line and branch coverage per file and in total. Returns the two totals."""
    exclusions = read_exclusions(args.exclusions)
    used = set()
    lines = {}
    branches = {}
    for point in points:
        kind = point.get("t")
        source = os.path.normpath(point.get("f", ""))
        if kind not in ("line", "branch") or not measured(source, args):
            continue
        line = int(point["l"])
        excluded = [entry for entry in exclusions if excludes(entry, source, line)]
        if excluded:
            used.update(entry[4] for entry in excluded)
            continue
        # Both kinds mark their lines, and branch arms are counted apart
        for number in point_lines(point):
            key = (source, number)
            lines[key] = max(lines.get(key, 0), point["count"])
        if kind == "branch":
            key = (source, line, point.get("n", ""), point.get("o", ""))
            branches[key] = branches.get(key, 0) + point["count"]
    stale = [entry for entry in exclusions if entry[4] not in used]
    if stale:
        for target, first, last, _, number in stale:
            scope = f"{target} all" if first is None else f"{target}:{first}-{last}"
            print(f"exclusion {scope} (line {number}) matches no coverage point")
        raise CoverageError("stale exclusions")

    files = sorted({key[0] for key in lines} | {key[0] for key in branches})
    if not files:
        raise CoverageError(f"no coverage point falls in {args.rtl}")
    print(f"{'File':<34}{'Lines':>16}{'':>9}{'Branches':>16}")
    totals = [0, 0, 0, 0]
    for source in files:
        line_hits = [count for key, count in lines.items() if key[0] == source]
        branch_hits = [count for key, count in branches.items() if key[0] == source]
        figures = [sum(1 for count in line_hits if count), len(line_hits),
                   sum(1 for count in branch_hits if count), len(branch_hits)]
        totals = [total + figure for total, figure in zip(totals, figures)]
        print(f"{source:<34}{figures[0]:>7} / {figures[1]:<6}{percent(*figures[:2]):6.1f} %"
              f"{figures[2]:>7} / {figures[3]:<6}{percent(*figures[2:]):6.1f} %")
    print(f"{'Total':<34}{totals[0]:>7} / {totals[1]:<6}{percent(*totals[:2]):6.1f} %"
          f"{totals[2]:>7} / {totals[3]:<6}{percent(*totals[2:]):6.1f} %")
    print(f"{len(exclusions)} exclusions from {args.exclusions}")
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for source, number in sorted(key for key, count in lines.items() if not count):
                handle.write(f"line {source}:{number}\n")
            for source, number, column, arm in sorted(key for key, count in branches.items() if not count):
                handle.write(f"branch {source}:{number} column {column} {arm}\n")
    return percent(*totals[:2]), percent(*totals[2:])


def cover_name(point):
    """Full name of a cover property or covergroup bin, or None for code coverage."""
    kind = point.get("t")
    page = point.get("page", "")
    if kind == "covergroup" or page.startswith("v_covergroup"):
        return point.get("h", "")
    if kind == "user" or page.startswith("v_user"):
        name = point.get("h", "")
        label = point.get("o", "")
        if label and not name.endswith(label):
            name = f"{name}.{label}"
        return name
    return None


def cover_report(points, args):
    """Prints the cover properties and covergroup bins with their counts. Returns the required ones missed."""
    covers = {}
    for point in points:
        name = cover_name(point)
        if name is not None:
            covers[name] = covers.get(name, 0) + point["count"]
    if not os.path.exists(args.cover_points):
        raise CoverageError(f"cover point list {args.cover_points} does not exist")
    required = [text.split()[0] for _, text in read_lines(args.cover_points)]
    print(f"{len(covers)} cover points and bins in the testbench and RTL")
    for name in sorted(covers):
        print(f"{covers[name]:>10}  {name}")
    missed = []
    for name in required:
        counts = [count for full, count in covers.items() if full == name or full.endswith("." + name)]
        if not counts:
            missed.append(f"{name} (not found)")
        elif not sum(counts):
            missed.append(f"{name} (never hit)")
    print(f"{len(required) - len(missed)} of {len(required)} required cover points hit")
    return missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--filelist", default="dv/tb/tb.f")
    parser.add_argument("--top", default="tb")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--missed", help="file for the lines and branches never reached")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    try:
        tests = read_tests(args.list, args.filelist, args.top)
        known = read_known(args.known)
        for folder in ("data", "logs"):
            os.makedirs(os.path.join(args.build, folder), exist_ok=True)
        print(f"building {args.top} with coverage", flush=True)
        binary = build(args)

        failed = []
        data = []
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for name, reason, seconds, path in pool.map(lambda test: run_test(args, binary, test), tests):
                status = "PASS" if reason is None else ("XFAIL" if name in known else "FAIL")
                print(f"{status:<6}{name:<32}{seconds:7.1f} s" + (f"  {reason}" if reason else ""), flush=True)
                if reason is None:
                    data.append(path)
                elif name not in known:
                    failed.append(name)
        if not data:
            raise CoverageError("no test passed")

        # Only passing tests count
        merged = os.path.join(args.build, "merged.dat")
        command = ["verilator_coverage", "--write", merged] + data
        if run_logged(command, os.path.join(args.build, "merge.log"), BUILD_TIMEOUT) != 0:
            raise CoverageError("merge failed, see merge.log")
        points = parse_points(merged)
        print(f"{len(data)} of {len(tests)} tests merged")
        line_total, branch_total = code_report(points, args)
        missed = cover_report(points, args)
    except (OSError, subprocess.SubprocessError, CoverageError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1

    problems = []
    if failed:
        problems.append("failing tests: " + " ".join(failed))
    if line_total < args.threshold:
        problems.append(f"line coverage {line_total:.1f} % is below {args.threshold:g} %")
    if branch_total < args.threshold:
        problems.append(f"branch coverage {branch_total:.1f} % is below {args.threshold:g} %")
    if missed:
        problems.append("cover points missed: " + ", ".join(missed))
    for problem in problems:
        print(problem)
    print("coverage " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
