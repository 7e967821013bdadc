#!/usr/bin/env python3
"""Runs the synthesized netlist of the whole block in Poppy: one top-level test, and the reset check from X.

The netlist takes the place of the RTL in the testbench's file list. Packages
of the RTL stay, because the testbench imports them, and the cells run from
the PDK's Verilog models without timing.
"""

import argparse
import glob
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402  pylint: disable=wrong-import-position


def is_package(path):
    with open(path, encoding="utf-8") as handle:
        return any(line.lstrip().startswith("package ") for line in handle)


def set_values(source, target, assignments):
    """Copy of a testbench package with some of its localparam values replaced."""
    with open(source, encoding="utf-8") as handle:
        text = handle.read()
    for assignment in assignments:
        name, _, value = assignment.partition("=")
        pattern = re.compile(rf"^(\s*localparam\s+(?:\w+\s+)*{re.escape(name)}\s*=\s*)[^;]+;", re.M)
        text, count = pattern.subn(lambda match, value=value: f"{match.group(1)}{value};", text)
        if count != 1:
            raise run_tests.ListError(f"{source} sets {name} {count} times, not once")
    with open(target, "w", encoding="utf-8") as handle:
        handle.write(text)


def write_list(path, testbench_list, rtl_list, netlist, cell_models, extra, replaced=None, dropped=()):
    rtl = set(run_tests.expand_filelist(rtl_list))
    replaced = replaced or {}
    words = []
    for word in run_tests.expand_filelist(testbench_list):
        if word in rtl and word.endswith(".sv") and not is_package(word):
            continue
        if os.path.basename(word) in dropped:
            continue
        words.append(replaced.get(word, word))
    words += [netlist] + cell_models + extra
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(words) + "\n")


def run(name, filelist, top, seed, plusargs, folder, timeout):
    log_path = os.path.join(folder, name + ".log")
    command = ["poppy", "sim", "-f", filelist, "--top", top, "--seed", str(seed), "-nospecify",
               "--threads", "1", f"+seed={seed}"] + plusargs
    code, seconds = run_tests.run_logged(command, log_path, timeout, os.getcwd())
    reason = run_tests.judge_log(log_path, code)
    status = "PASS" if reason is None else "FAIL"
    print(f"{status:<6}{name:<32}{'poppy':<10}{seconds:7.1f} s" + (f"  {reason}  ({log_path})" if reason else ""),
          flush=True)
    return reason is None


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cell-models", required=True, help="glob patterns of the cells' Verilog models")
    parser.add_argument("--rtl-list", default="rtl/tio_obt.f")
    parser.add_argument("--tb-list", default="dv/tb/tb.f")
    parser.add_argument("--tb-top", default="tb")
    parser.add_argument("--test", default="smoke")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reset-tb", default="dv/gate/tb_gate_reset.sv")
    parser.add_argument("--reset-top", default="tb_gate_reset")
    parser.add_argument("--models-list", default="rtl/ram/models.f")
    parser.add_argument("--build", default="build/gate")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--tb-package", help="testbench package whose sizes follow the netlist")
    parser.add_argument("--tb-values", nargs="*", default=[], help="NAME=VALUE of localparams in --tb-package")
    parser.add_argument("--tb-drop", nargs="*", default=[],
                        help="testbench files that reach into the RTL and are left out")
    parser.add_argument("--tb-extra", nargs="*", default=[], help="files added to the test's list")
    args = parser.parse_args()

    results_path = os.path.join(args.build, "results.txt")
    if os.path.exists(results_path):
        os.remove(results_path)
    try:
        if not os.path.isfile(args.netlist):
            raise run_tests.ListError(f"netlist {args.netlist} does not exist")
        cell_models = sorted(path for pattern in args.cell_models.split() for path in glob.glob(pattern))
        if not cell_models:
            raise run_tests.ListError(f"no cell models match {args.cell_models}")
        os.makedirs(args.build, exist_ok=True)
        replaced = {}
        if args.tb_package:
            copy = os.path.join(args.build, os.path.basename(args.tb_package))
            set_values(args.tb_package, copy, args.tb_values)
            replaced[args.tb_package] = copy
        test_list = os.path.join(args.build, "test.f")
        write_list(test_list, args.tb_list, args.rtl_list, args.netlist, cell_models, args.tb_extra,
                   replaced, set(args.tb_drop))

        # The reset check needs the packages, the macro models and its own top
        reset_list = os.path.join(args.build, "reset.f")
        packages = [word for word in run_tests.expand_filelist(args.rtl_list)
                    if word.endswith(".sv") and is_package(word)]
        with open(reset_list, "w", encoding="utf-8") as handle:
            handle.write("\n".join(["--timescale", "1ps/1ps"] + packages + ["-f", args.models_list, args.netlist]
                                   + cell_models + [args.reset_tb]) + "\n")
    except (OSError, run_tests.ListError) as error:
        print(f"run_gate: {error}", file=sys.stderr)
        return 1

    runs = [
        (f"gate_{args.test}", test_list, args.tb_top, [f"+TEST={args.test}"]),
        ("gate_reset_from_x", reset_list, args.reset_top, []),
    ]
    results = []
    for name, filelist, top, plusargs in runs:
        results.append(run(name, filelist, top, args.seed, plusargs, args.build, args.timeout))
        with open(results_path, "a", encoding="utf-8") as handle:
            handle.write(f"{name} {'PASS' if results[-1] else 'FAIL'}\n")
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
