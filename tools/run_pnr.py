#!/usr/bin/env python3
"""Synthesis with gatesyn, layout with laypnr under the OpenROAD flow, and eqcheck of each unit.

Units run one after another, because a layout takes the cores it is given.
Each step writes its log into the unit's folder and a line into status.txt,
which tools/pnr_report.py reads.
"""

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time


class StepError(Exception):
    pass


def run_logged(command, log_path, timeout, cwd=None, env=None):
    """Exit code, or None after a time-out."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   cwd=cwd, env=env, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def declared_parameters(filelist, module):
    """Names of the parameters in the header of a module of the file list."""
    with open(filelist, encoding="utf-8") as handle:
        paths = [line.split("//")[0].strip() for line in handle]
    for path in paths:
        if not path or path.startswith(("-", "+", "#")) or not os.path.isfile(path):
            continue
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        found = re.search(rf"^\s*module\s+{re.escape(module)}\b", text, re.M)
        if found:
            header = text[found.end():text.find(");", found.end())]
            return set(re.findall(r"parameter\s+(?:\w+\s+)*([A-Z_][A-Z0-9_]*)\s*=", header))
    raise StepError(f"no file of {filelist} declares module {module}")


class Unit:
    def __init__(self, args, name):
        self.args = args
        self.name = name
        self.folder = os.path.abspath(os.path.join(args.build, name))
        self.synth = os.path.join(self.folder, "synth")
        self.layout = os.path.join(self.folder, "layout")
        self.eqcheck = os.path.join(self.folder, "eqcheck")
        self.inputs = os.path.join(self.eqcheck, "in")
        self.status = os.path.join(self.folder, "status.txt")
        self.budgets = os.path.abspath(os.path.join(args.budgets, name + ".sdc"))

    def record(self, step, result, seconds):
        with open(self.status, "a", encoding="utf-8") as handle:
            handle.write(f"{step} {result} {seconds:.0f}\n")
        print(f"{self.name:<16}{step:<10}{result:<12}{seconds:7.0f} s", flush=True)

    def step(self, name, command, timeout, cwd=None, env=None):
        log_path = os.path.join(self.folder, name + ".log")
        start = time.monotonic()
        code = run_logged(command, log_path, timeout, cwd=cwd, env=env)
        seconds = time.monotonic() - start
        if code is None:
            self.record(name, "timeout", seconds)
            raise StepError(f"{name} timed out after {timeout} s, see {log_path}")
        self.record(name, f"exit={code}", seconds)
        if code != 0:
            raise StepError(f"{name} ended with {code}, see {log_path}")

    def run_synthesis(self):
        args = self.args
        env = dict(os.environ,
                   SYNTH_TOP=self.name, SYNTH_FILELIST=args.filelist, SYNTH_STD_LIBS=args.std_libs,
                   SYNTH_MACRO_LIBS=args.macro_libs, SYNTH_SDC=args.synth_sdc, SYNTH_RESET=args.reset,
                   SYNTH_DONT_USE=args.dont_use, SYNTH_THREADS=str(args.cores),
                   SYNTH_STAGES=os.path.join(self.inputs, "stages"), SYNTH_KEEP="", SYNTH_WORDS="0",
                   PORT_BUDGETS=self.budgets, SYNTH_PARAMETERS=" ".join(args.parameters))
        self.step("synth", ["gatesyn", "tools/synth.tcl", self.synth], args.synth_timeout, env=env)
        netlist = os.path.join(self.synth, self.name + ".v")
        if not os.path.isfile(netlist):
            raise StepError(f"synthesis wrote no {netlist}")

        # Reference for the equivalence check, from the same sources
        command = ["gatesyn", "ref", "--top", self.name, "-o", os.path.join(self.inputs, "ref.v"),
                   "--findings", os.path.join(self.inputs, "ref.found")]
        for lib in args.macro_libs.split():
            command += ["--lib", lib]
        declared = declared_parameters(args.filelist, self.name)
        for assignment in args.parameters:
            if assignment.split("=")[0] in declared:
                command += ["-G", assignment]
        command += ["-f", args.filelist]
        self.step("reference", command, args.synth_timeout)
        return netlist

    def run_layout(self, netlist):
        args = self.args
        os.makedirs(self.layout, exist_ok=True)
        command = ["make", "-f", os.path.join(args.flow_home, "Makefile"),
                   f"DESIGN_CONFIG={os.path.abspath(args.config)}", f"DESIGN_NAME={self.name}",
                   f"FLOW_HOME={args.flow_home}", f"WORK_HOME={self.layout}",
                   f"OPENROAD_EXE={shutil.which('laypnr')}", f"SYNTH_NETLIST_FILES={netlist}",
                   f"NUM_CORES={args.cores}", "finish"]
        self.step("layout", command, args.layout_timeout, cwd=self.layout,
                  env=dict(os.environ, PORT_BUDGETS=self.budgets))
        routed = os.path.join(self.layout, "results", "asap7", self.name, "base", "6_final.v")
        if not os.path.isfile(routed):
            raise StepError(f"layout wrote no {routed}")
        return routed

    def run_eqcheck(self, routed):
        args = self.args
        shutil.copy(routed, os.path.join(self.inputs, "routed.v"))
        libs = args.std_libs.split() + args.macro_libs.split()
        job = [
            "input_paths:",
            "  - ['in/ref.v', 'in/ref.v.boxes']",
            "  - ['in/routed.v', 'in/ref.v.boxes']",
            f"verilog_design1_top: '{self.name}'",
            f"verilog_design2_top: '{self.name}'",
            "liberty_files: [" + ", ".join(f"'{lib}'" for lib in libs) + "]",
            "mode: replace",
            "golden_x: free",
            "coarse_cells: true",
            f"clock: ['{args.clock}']",
            "hints: ['in/stages']",
            f"budget_wall_s: {args.eqcheck_wall}",
            "report_json: 'report.json'",
        ]
        with open(os.path.join(self.eqcheck, "job.yaml"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(job) + "\n")
        # It refuses inputs in its own folder, so they lie one folder below
        self.step("eqcheck", ["eqcheck", "--config", "job.yaml"], args.eqcheck_wall + 300, cwd=self.eqcheck)

    def run(self):
        if os.path.exists(self.folder):
            shutil.rmtree(self.folder)
        os.makedirs(self.inputs)
        try:
            if not os.path.isfile(self.budgets):
                raise StepError(f"no port budgets in {self.budgets}")
            netlist = self.run_synthesis()
            routed = self.run_layout(netlist)
            self.run_eqcheck(routed)
        except (StepError, OSError) as error:
            print(f"{self.name}: {error}", flush=True)
            return False
        return True


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--build", default="build/pnr")
    parser.add_argument("--filelist", default="rtl/tio_obt.f")
    parser.add_argument("--config", default="syn/config.mk")
    parser.add_argument("--synth-sdc", required=True)
    parser.add_argument("--budgets", required=True, help="folder of the unit port budgets")
    parser.add_argument("--std-libs", required=True)
    parser.add_argument("--macro-libs", required=True)
    parser.add_argument("--dont-use", required=True)
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    parser.add_argument("--cores", type=int, default=4)
    parser.add_argument("--synth-timeout", type=int, default=1800)
    parser.add_argument("--layout-timeout", type=int, default=5400)
    parser.add_argument("--eqcheck-wall", type=int, default=3600)
    parser.add_argument("--parameters", nargs="*", default=[],
                        help="NAME=VALUE for every unit that has the parameter NAME")
    args = parser.parse_args()

    for tool in ("gatesyn", "laypnr", "eqcheck", "make"):
        if shutil.which(tool) is None:
            print(f"run_pnr: {tool} is not on the path", file=sys.stderr)
            return 1
    failed = [name for name in args.units if not Unit(args, name).run()]
    if failed:
        print("failed: " + " ".join(failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
