#!/usr/bin/env python3
"""Runs every proof of formal/proofs.txt from the repository root, each under a time limit.

A line reads: name [timeout=SECONDS] [cores=N] command... Proofs run side by
side as long as their cores add up to at most --cores. A proof passes only if
its command exits with 0, its log holds a pass line of SymbiYosys or eqy, and
no line reports a failed, unknown or timed-out result.
"""

import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

DEFAULT_TIMEOUT = 1800
PASS_PATTERN = re.compile(r"DONE \(PASS\b|Successfully proved")
BAD_PATTERN = re.compile(r"DONE \((FAIL|UNKNOWN|TIMEOUT|ERROR)\b|\b(Failed to prove|ERROR:|UNKNOWN|TIMEOUT)\b")


class ListError(Exception):
    pass


def read_proofs(path):
    if not os.path.isfile(path):
        raise ListError(f"proof list {path} does not exist")
    proofs = []
    names = set()
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip()
            if not text:
                continue
            words = shlex.split(text)
            name = words[0]
            timeout = DEFAULT_TIMEOUT
            cores = 1
            while len(words) > 1 and re.fullmatch(r"(timeout|cores)=\d+", words[1]):
                key, value = words[1].split("=", 1)
                if key == "timeout":
                    timeout = int(value)
                else:
                    cores = max(1, int(value))
                words = words[:1] + words[2:]
            if len(words) < 2:
                raise ListError(f"{path}:{number}: expected a name and a command")
            if name in names:
                raise ListError(f"{path}:{number}: proof {name} is listed twice")
            names.add(name)
            proofs.append((name, timeout, cores, words[1:]))
    if not proofs:
        raise ListError(f"{path} lists no proof")
    return proofs


def descendants(pid):
    """Every process below pid, found through the parent links in /proc."""
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                parent = int(handle.read().rsplit(")", 1)[1].split()[1])
        except (OSError, ValueError, IndexError):
            continue
        children.setdefault(parent, []).append(int(entry))
    found = []
    pending = [pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def stop(process):
    """Kills a proof and all it started. Solvers run in process groups of their own, so the
    tree is frozen first and then killed, to leave no orphan behind."""
    frozen = set()
    for _ in range(3):
        pids = [process.pid] + descendants(process.pid)
        for pid in set(pids) - frozen:
            try:
                os.kill(pid, signal.SIGSTOP)
            except ProcessLookupError:
                pass
            frozen.add(pid)
    for pid in frozen:
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    process.wait()


def run_proof(name, timeout, command, folder):
    log_path = os.path.join(folder, name + ".log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
        except OSError as error:
            return f"cannot start: {error}", 0.0, log_path
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop(process)
            return f"time limit of {timeout} s", time.monotonic() - start, log_path
    seconds = time.monotonic() - start
    passed = False
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        for line in handle.readlines()[1:]:
            if BAD_PATTERN.search(line):
                return "log reports: " + line.strip()[:120], seconds, log_path
            if PASS_PATTERN.search(line):
                passed = True
    if code != 0:
        return f"exit code {code}", seconds, log_path
    if not passed:
        return "no pass line in the log", seconds, log_path
    return None, seconds, log_path


def run_all(proofs, folder, budget):
    """Starts proofs in list order while their cores fit the budget. A proof
    that needs more than the whole budget runs once nothing else does."""
    results = {}
    lock = threading.Condition()
    used = [0]

    def work(name, timeout, cores, command):
        reason, seconds, log_path = run_proof(name, timeout, command, folder)
        with lock:
            results[name] = (reason, seconds, log_path)
            used[0] -= cores
            if reason is None:
                print(f"PASS  {name:<24}{seconds:7.0f} s", flush=True)
            else:
                print(f"FAIL  {name:<24}{seconds:7.0f} s  {reason}  ({log_path})", flush=True)
            lock.notify_all()

    threads = []
    for name, timeout, cores, command in proofs:
        with lock:
            while used[0] > 0 and used[0] + cores > budget:
                lock.wait()
            used[0] += cores
        thread = threading.Thread(target=work, args=(name, timeout, cores, command))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default="formal/proofs.txt")
    parser.add_argument("--logs", default="build/formal")
    parser.add_argument("--only", nargs="*", help="run only these proofs")
    parser.add_argument("--cores", type=int, default=os.cpu_count() or 1,
                        help="cores that the proofs may take at once")
    args = parser.parse_args()

    try:
        proofs = read_proofs(args.list)
        if args.only:
            missing = set(args.only) - {proof[0] for proof in proofs}
            if missing:
                raise ListError("not in the proof list: " + " ".join(sorted(missing)))
            proofs = [proof for proof in proofs if proof[0] in args.only]
        if args.cores < 1:
            raise ListError("--cores must be at least 1")
    except (OSError, ListError) as error:
        print(f"run_proofs: {error}", file=sys.stderr)
        return 1

    os.makedirs(args.logs, exist_ok=True)
    start = time.monotonic()
    results = run_all(proofs, args.logs, args.cores)
    passed = sum(1 for reason, _, _ in results.values() if reason is None)
    print(f"wall time {time.monotonic() - start:.0f} s on up to {args.cores} cores", flush=True)
    print(f"{passed} passed, {len(proofs) - passed} failed")
    return 0 if passed == len(proofs) else 1


if __name__ == "__main__":
    sys.exit(main())
