#!/usr/bin/env python3
"""Runs the test list in Poppy and, for the tests that the second list names, in Verilator.

A list line reads: name filelist top seed [words...]. The words are plusargs
(+name or +name=value, passed to the simulation), random-init[=MODULE] (the
module's registers and memories start at random values, tio_obt by default),
timeout=SECONDS and long (a test of minutes, started ahead of the Verilator
builds and the other tests so that it does not finish last). Lines ending in
.c, .cc or .cpp in a file list are DPI sources. The coverage script reads the
list through parse_list.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

DEFAULT_TIMEOUT = 300
BUILD_TIMEOUT = 1800
DEFAULT_RANDOM_MODULE = "tio_obt"
C_SUFFIXES = (".c", ".cc", ".cpp")
PASS_LINE = "TEST PASSED"
FAIL_MARKS = ("ERROR", "FATAL")
VERILATOR_FAIL_MARKS = ("%Error", "%Fatal")

print_lock = threading.Lock()


class ListError(Exception):
    pass


class Test:
    def __init__(self, name, filelist, top, seed, plusargs, random_module, timeout, long_run, line):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.random_module = random_module
        self.timeout = timeout
        self.long_run = long_run
        self.line = line


def read_lines(path):
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip()
            if text:
                yield number, text


def parse_list(path):
    tests = []
    names = set()
    for number, text in read_lines(path):
        words = text.split()
        if len(words) < 4:
            raise ListError(f"{path}:{number}: expected name, file list, top and seed")
        name, filelist, top, seed = words[:4]
        if name in names:
            raise ListError(f"{path}:{number}: test {name} is listed twice")
        if not seed.isdigit():
            raise ListError(f"{path}:{number}: seed {seed} is not a number")
        plusargs = []
        random_module = None
        timeout = DEFAULT_TIMEOUT
        long_run = False
        for word in words[4:]:
            if word.startswith("+"):
                plusargs.append(word)
            elif word == "random-init":
                random_module = DEFAULT_RANDOM_MODULE
            elif word.startswith("random-init="):
                random_module = word.split("=", 1)[1]
            elif re.fullmatch(r"timeout=\d+", word):
                timeout = int(word.split("=", 1)[1])
            elif word == "long":
                long_run = True
            else:
                raise ListError(f"{path}:{number}: unknown word {word}")
        names.add(name)
        tests.append(Test(name, filelist, top, int(seed), plusargs, random_module, timeout, long_run, number))
    return tests


def parse_names(path):
    """Names with an optional reason, from a file of name lines."""
    entries = {}
    if path is None or not os.path.exists(path):
        return entries
    for _, text in read_lines(path):
        name, _, reason = text.partition(" ")
        entries[name] = reason.strip()
    return entries


def expand_filelist(path, seen=None):
    """Words of a file list with nested lists expanded, paths as given."""
    seen = set() if seen is None else seen
    if path in seen:
        raise ListError(f"file list {path} includes itself")
    seen.add(path)
    if not os.path.isfile(path):
        raise ListError(f"file list {path} does not exist")
    with open(path, encoding="utf-8") as handle:
        text = re.sub(r"//[^\n]*|#[^\n]*", "", handle.read())
    words = shlex.split(text)
    out = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if word == "-F":
                nested = os.path.join(os.path.dirname(path), nested)
            out.extend(expand_filelist(nested, seen))
            index += 2
            continue
        out.append(word)
        index += 1
    return out


def run_logged(command, log_path, timeout, cwd):
    """Runs a command into a log file. Returns (exit code or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   cwd=cwd, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def judge_log(log_path, code, extra_marks=()):
    """Reason for a failure, or None for a pass."""
    if code is None:
        return "wall-clock time-out"
    passed = False
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.readlines()[1:]
    for line in lines:
        if PASS_LINE in line:
            passed = True
        if any(mark in line for mark in FAIL_MARKS + tuple(extra_marks)):
            return "error line: " + line.strip()[:100]
    if code != 0:
        return f"exit code {code}"
    if not passed:
        return f"no {PASS_LINE} line"
    return None


class Runner:
    def __init__(self, args, tests, known, root):
        self.args = args
        self.tests = tests
        self.known = known
        self.root = root
        self.results = []

    def report(self, test, simulator, reason, seconds, log_path):
        known = test.name in self.known
        if reason is None:
            status = "XPASS" if known else "PASS"
        else:
            status = "XFAIL" if known else "FAIL"
        self.results.append((test.name, simulator, status))
        text = f"{status:<6}{test.name:<32}{simulator:<10}{seconds:7.1f} s"
        if reason is not None:
            text += f"  {reason}  ({os.path.relpath(log_path, self.root)})"
        if known:
            text += f"  [known: {self.known[test.name]}]" if reason else "  [listed as a known failure]"
        with print_lock:
            print(text, flush=True)

    def fail_early(self, test, simulator, reason):
        self.report(test, simulator, reason, 0.0, os.path.join(self.args.build, "none"))

    # Poppy
    def run_poppy(self, test):
        folder = os.path.join(self.args.build, "poppy")
        os.makedirs(folder, exist_ok=True)
        log_path = os.path.join(folder, test.name + ".log")
        status_path = os.path.join(folder, test.name + ".status")
        if not os.path.isfile(test.filelist):
            self.fail_early(test, "poppy", f"file list {test.filelist} does not exist")
            return
        command = ["poppy", "sim", "-f", test.filelist, "--top", test.top, "--seed", str(test.seed),
                   "--threads", "1", "--status", status_path, "--status-ended"]
        if test.random_module:
            command += [f"--two-state=random:{test.seed}", "--two-state-module", test.random_module]
        command += [f"+seed={test.seed}"] + test.plusargs
        code, seconds = run_logged(command, log_path, test.timeout, self.root)
        reason = judge_log(log_path, code)
        if reason is not None and code is not None and os.path.exists(status_path):
            with open(status_path, encoding="utf-8") as handle:
                if handle.readline().startswith("refused"):
                    reason = "build error"
        self.report(test, "poppy", reason, seconds, log_path)

    # Verilator
    def build_verilator(self, filelist, top):
        key = re.sub(r"[^\w]+", "_", filelist) + "__" + top
        folder = os.path.abspath(os.path.join(self.args.build, "verilator", key))
        os.makedirs(folder, exist_ok=True)
        log_path = os.path.join(folder, "build.log")
        try:
            words = expand_filelist(filelist)
        except ListError as error:
            return None, str(error), log_path
        sources = []
        objects = []
        include = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True, text=True,
                                 check=False).stdout.strip()
        for word in words:
            if word.endswith(C_SUFFIXES):
                objects.append(os.path.join(folder, os.path.basename(word) + ".o"))
                compiler = "gcc" if word.endswith(".c") else "g++"
                command = [compiler, "-c", "-O2", "-fPIC", "-I" + os.path.join(include, "include", "vltstd"),
                           word, "-o", objects[-1]]
                code, _ = run_logged(command, os.path.join(folder, os.path.basename(word) + ".log"),
                                     BUILD_TIMEOUT, self.root)
                if code != 0:
                    return None, f"C build of {word} failed", os.path.join(folder, os.path.basename(word) + ".log")
            else:
                sources.append(word)
        flat_list = os.path.join(folder, "files.f")
        with open(flat_list, "w", encoding="utf-8") as handle:
            handle.write("\n".join(sources + objects) + "\n")
        command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique",
                   "--top-module", top, "-Mdir", folder, "-o", "sim", "-j", str(self.args.jobs), "-f", flat_list]
        code, _ = run_logged(command, log_path, BUILD_TIMEOUT, self.root)
        if code is None:
            return None, "build time-out", log_path
        if code != 0:
            return None, "build error", log_path
        return os.path.join(folder, "sim"), None, log_path

    def run_verilator(self, test, binary):
        folder = os.path.join(self.args.build, "verilator")
        log_path = os.path.join(folder, test.name + ".log")
        command = [binary, f"+verilator+seed+{test.seed}", f"+seed={test.seed}"]
        if test.random_module:
            command.append("+verilator+rand+reset+2")
        command += test.plusargs
        code, seconds = run_logged(command, log_path, test.timeout, self.root)
        self.report(test, "verilator", judge_log(log_path, code, VERILATOR_FAIL_MARKS), seconds, log_path)

    def run(self, verilator_names):
        with concurrent.futures.ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            # Long tests first, then the Verilator builds, whose runs queue
            # behind them, then the rest
            pending = set()
            run_poppy = self.args.simulator in ("poppy", "both")
            if run_poppy:
                pending |= {pool.submit(self.run_poppy, test) for test in self.tests if test.long_run}
            builds = {}
            if self.args.simulator in ("verilator", "both"):
                for test in self.tests:
                    if test.name not in verilator_names:
                        continue
                    key = (test.filelist, test.top)
                    if key not in builds:
                        builds[key] = pool.submit(self.build_verilator, *key)
                        pending.add(builds[key])
            if run_poppy:
                pending |= {pool.submit(self.run_poppy, test) for test in self.tests if not test.long_run}
            waiting = {key: [t for t in self.tests if t.name in verilator_names and (t.filelist, t.top) == key]
                       for key in builds}
            while pending:
                done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    future.result()
                    for key, build in builds.items():
                        if build is not future:
                            continue
                        binary, reason, log_path = future.result()
                        for test in waiting[key]:
                            if binary is None:
                                self.report(test, "verilator", reason, 0.0, log_path)
                            else:
                                pending.add(pool.submit(self.run_verilator, test, binary))


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--verilator-list", default="dv/tests/verilator.txt")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--simulator", choices=("poppy", "verilator", "both"), default="both")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*", help="run only these tests")
    args = parser.parse_args()
    root = os.getcwd()

    try:
        if not os.path.isfile(args.list):
            raise ListError(f"test list {args.list} does not exist")
        tests = parse_list(args.list)
        known = parse_names(args.known)
        verilator_names = set(parse_names(args.verilator_list))
        listed = {test.name for test in tests}
        strays = sorted((set(known) | verilator_names) - listed)
        if strays:
            raise ListError(f"named in a side list but not in {args.list}: " + " ".join(strays))
        if args.only:
            missing = set(args.only) - listed
            if missing:
                raise ListError("not in the test list: " + " ".join(sorted(missing)))
            tests = [test for test in tests if test.name in args.only]
        if not tests:
            raise ListError("no tests to run")
    except (OSError, ListError) as error:
        print(f"run_tests: {error}", file=sys.stderr)
        return 1

    os.makedirs(args.build, exist_ok=True)
    runner = Runner(args, tests, known, root)
    runner.run(verilator_names)

    passed = sum(1 for _, _, status in runner.results if status in ("PASS", "XPASS"))
    failed = len(runner.results) - passed
    unexpected = sum(1 for _, _, status in runner.results if status == "FAIL")
    known_failed = sum(1 for _, _, status in runner.results if status == "XFAIL")
    unexpected_pass = sum(1 for _, _, status in runner.results if status == "XPASS")
    if known_failed:
        print(f"{known_failed} runs failed as listed in {args.known}, and are counted apart")
    if unexpected_pass:
        print(f"{unexpected_pass} runs of known failures passed unexpectedly")
    # The closing line counts the runs that decide the exit status
    print(f"{passed} passed, {failed - known_failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
