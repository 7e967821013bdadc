#!/usr/bin/env python3
"""Port budgets of the units from the whole block's synthesis, and their check.

The block is synthesized with every unit kept in place under its own ports,
each unit netlist is then timed alone with all its ports at the clock edge,
and the times at the ports decide how each boundary's period is shared. The
budgets are written as one constraint file per unit, which syn/tio_obt.sdc
reads through PORT_BUDGETS. The check reads those files back and fails on a
boundary whose delays do not add up, and on a path that cannot meet them.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys

BUDGET_LINE = re.compile(
    r"^set_(input|output)_delay -(max|min) (\S+) -clock (clk_io|clk -add_delay) \[get_ports \{(\S+)\}\]$")

# Clock of each bound in the budget files. Both bounds between units count
# from clk_io, and both bounds of the block's own ports from clk at the pin.
BLOCK_CLOCK = "clk -add_delay"
BOUNDARY_CLOCK = "clk_io"


# A path through a unit from port to port is counted with 50 ps more than
# its time in synthesis, for the wires to its two ports, which the synthesis
# estimate leaves out (53 ps there and 98 ps in the layout of tio_coalescer).
# The midpoints leave such a path no more than the time counted for it.
THROUGH_WIRES = 50.0


class BudgetError(Exception):
    pass


# Constraint figures

def sdc_figures(path):
    """The plain 'set name number' lines of the constraints file."""
    figures = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^set\s+(\w+)\s+(-?\d+(?:\.\d+)?)\s*$", line)
            if match:
                figures[match.group(1)] = float(match.group(2))
    needed = ["clock_period", "boundary_margin", "boundary_skew", "boundary_input_min", "boundary_output_min",
              "input_delay_max",
              "input_delay_min", "output_delay_max", "output_delay_min"]
    absent = [name for name in needed if name not in figures]
    if absent:
        raise BudgetError(f"{path} does not set {' '.join(absent)}")
    if not 0 <= figures["boundary_skew"] <= figures["boundary_margin"]:
        raise BudgetError(f"{path}: boundary_skew must lie between 0 and boundary_margin")
    return figures


def fanout_limit(path):
    """Fan-out limit of the budget synthesis, from its constraints."""
    with open(path, encoding="utf-8") as handle:
        limits = re.findall(r"^\s*set_max_fanout\s+(\d+)\s", handle.read(), re.M)
    if len(limits) != 1:
        raise BudgetError(f"{path} must set one fan-out limit")
    return int(limits[0])


# Netlist

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def read_modules(path):
    """Module name -> text, from a netlist of kept units."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    modules = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\(.*?^endmodule\b", text, re.S | re.M):
        modules[match.group(1)] = match.group(0)
    if not modules:
        raise BudgetError(f"no module in {path}")
    return modules


def port_bits(module_text):
    """Port name -> (direction, list of bit names, most significant first)."""
    ports = {}
    body = strip_comments(module_text)
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);",
                             body, re.M):
        direction, high, low = match.group(1), match.group(2), match.group(3)
        for name in match.group(4).split(","):
            name = name.strip()
            if high is None:
                ports[name] = (direction, [name])
            else:
                step = -1 if int(high) >= int(low) else 1
                ports[name] = (direction, [f"{name}[{index}]" for index in
                                           range(int(high), int(low) + step, step)])
    return ports


def split_top_level(text):
    """Split on commas that are not inside braces or brackets."""
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "{[(":
            depth += 1
        elif char in "}])":
            depth -= 1
        elif char == "," and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts if part.strip()]


def expression_bits(expression, widths):
    """Net bits of a connection, most significant first. Constants become 'const'."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        inner = expression[1:-1].strip()
        repeat = re.match(r"^(\d+)\s*(\{.*\})$", inner, re.S)
        if repeat:
            return expression_bits(repeat.group(2), widths) * int(repeat.group(1))
        bits = []
        for part in split_top_level(inner):
            bits += expression_bits(part, widths)
        return bits
    constant = re.match(r"^(\d+)'[sS]?([bBhHdDoO])([0-9a-fA-FxXzZ_]+)$", expression)
    if constant:
        return ["const"] * int(constant.group(1))
    if expression.startswith("\\"):
        return [expression.split()[0]]
    select = re.match(r"^([\w$]+)\s*\[(\d+)(?::(\d+))?\]$", expression)
    if select:
        name, high = select.group(1), int(select.group(2))
        low = int(select.group(3)) if select.group(3) is not None else high
        step = -1 if high >= low else 1
        return [f"{name}[{index}]" for index in range(high, low + step, step)]
    if re.match(r"^[\w$]+$", expression):
        if expression in widths:
            return widths[expression]
        return [expression]
    raise BudgetError(f"connection not understood: {expression}")


class Boundaries:
    """Nets of the top module between units, block ports and buffers."""

    def __init__(self, modules, top, units, clock):
        self.top = top
        self.clock = clock
        self.units = units
        self.placed = set()
        self.ports = {unit: port_bits(modules[unit]) for unit in units}
        top_text = strip_comments(modules[top])
        top_ports = port_bits(top_text)
        widths = {}
        for name, (_, bits) in top_ports.items():
            widths[name] = bits
        for match in re.finditer(r"^\s*wire\s+\[(\d+):(\d+)\]\s+([\w$]+)\s*;", top_text, re.M):
            high, low = int(match.group(1)), int(match.group(2))
            step = -1 if high >= low else 1
            widths[match.group(3)] = [f"{match.group(3)}[{index}]" for index in range(high, low + step, step)]

        self.block_inputs = {bit for _, (direction, bits) in top_ports.items() if direction == "input"
                             for bit in bits}
        self.block_outputs = {bit for _, (direction, bits) in top_ports.items() if direction == "output"
                              for bit in bits}
        self.drivers = {}      # net -> ("unit", unit, bit) | ("block", bit) | ("const",)
        self.readers = {}      # net -> list of ("unit", unit, bit) | ("block", bit)
        self.buffers = {}      # output net -> input net
        for bit in self.block_inputs:
            self.drivers[bit] = ("block", bit)
        for bit in self.block_outputs:
            self.readers.setdefault(bit, []).append(("block", bit))

        body = top_text.split(";", 1)[1] if ";" in top_text else top_text
        for statement in body.split(";"):
            statement = statement.strip()
            if not statement or statement.startswith(("input", "output", "wire", "endmodule")):
                continue
            if statement.startswith("assign"):
                match = re.match(r"^assign\s+(.+?)\s*=\s*(.+)$", statement, re.S)
                if not match:
                    raise BudgetError(f"top-level assign not understood: {statement}")
                left = expression_bits(match.group(1), widths)
                right = expression_bits(match.group(2), widths)
                if len(left) != len(right):
                    raise BudgetError(f"top-level assign of unequal widths: {statement}")
                for out_net, in_net in zip(left, right):
                    self.buffers[out_net] = in_net
                continue
            match = re.match(r"^([\w$\\]\S*)\s+(\S+)\s*\((.*)\)$", statement, re.S)
            if not match:
                raise BudgetError(f"top-level statement not understood: {statement[:80]}")
            cell, name, pins = match.group(1), match.group(2), match.group(3)
            connections = {}
            for pin in split_top_level(pins):
                pin_match = re.match(r"^\.([\w$]+)\s*\((.*)\)$", pin, re.S)
                if not pin_match:
                    raise BudgetError(f"pin of {name} not understood: {pin[:80]}")
                connections[pin_match.group(1)] = expression_bits(pin_match.group(2), widths)
            if cell in units:
                self.add_unit(cell, connections)
            elif set(connections) == {"A", "Y"}:
                # Buffers and inverters between units are part of the wire
                self.buffers[connections["Y"][0]] = connections["A"][0]
            elif cell.startswith("TIE") and len(connections) == 1 and set(connections) <= {"H", "L"}:
                for net in connections.get("H", connections.get("L")):
                    self.drivers[net] = ("const",)
            else:
                raise BudgetError(f"top-level cell {name} ({cell}) is neither a unit nor a buffer")

        # Nets behind buffers take the source of the buffer's input
        for out_net, in_net in self.buffers.items():
            source = in_net
            seen = set()
            while source in self.buffers:
                if source in seen:
                    raise BudgetError(f"buffer loop at {source}")
                seen.add(source)
                source = self.buffers[source]
            self.readers.setdefault(source, []).extend(self.readers.pop(out_net, []))
        for net in list(self.readers):
            if net in self.buffers:
                raise BudgetError(f"net {net} is read behind a buffer and was not merged")

    def add_unit(self, unit, connections):
        if unit in self.placed:
            raise BudgetError(f"unit {unit} has more than one instance")
        for port, bits in connections.items():
            if port not in self.ports[unit]:
                raise BudgetError(f"{unit} has no port {port}")
            direction, port_bit_names = self.ports[unit][port]
            if len(bits) != len(port_bit_names):
                raise BudgetError(f"{unit}.{port}: {len(bits)} nets for {len(port_bit_names)} bits")
            for net, bit in zip(bits, port_bit_names):
                if direction == "output":
                    if net in self.drivers:
                        raise BudgetError(f"net {net} has two drivers")
                    self.drivers[net] = ("unit", unit, bit)
                elif direction == "input":
                    if net == "const":
                        continue
                    self.readers.setdefault(net, []).append(("unit", unit, bit))
                else:
                    raise BudgetError(f"{unit}.{port} is an inout port")
        self.placed.add(unit)

    def nets(self):
        """Every net with a unit on one side, with its driver and readers."""
        result = {}
        for net in set(self.drivers) | set(self.readers):
            if net == self.clock:
                continue
            driver = self.drivers.get(net)
            readers = self.readers.get(net, [])
            if driver is None:
                if net in self.buffers:
                    continue
                raise BudgetError(f"net {net} is read by {readers[0]} but has no driver")
            if driver[0] == "block" and not any(reader[0] == "unit" for reader in readers):
                continue
            result[net] = (driver, readers)
        return result


# Unit timing

def read_times(paths, period):
    """Spent time of each port bit on register paths and on paths through the unit."""
    registered, through, inputs = {}, {}, {}
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                words = line.split()
                if not words:
                    continue
                if words[0] in ("registered", "through") and len(words) == 3:
                    slack = float(words[2])
                    spent = None if slack > 1e29 else period - slack
                    (registered if words[0] == "registered" else through)[words[1]] = spent
                elif words[0] == "inputs" and len(words) >= 3:
                    inputs[words[1]] = [word.strip("{}") for word in words[2:]]
                else:
                    raise BudgetError(f"{path}:{number}: line not understood")
    if not registered or not through:
        raise BudgetError(f"port times missing in {' '.join(paths)}")
    return registered, through, inputs


def run_gatesyn(command, log_path, env):
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                              env=env, timeout=1800).returncode
    if code != 0:
        raise BudgetError(f"{' '.join(command[:2])} ended with {code}, see {log_path}")


def synthesize(args, folder):
    # gatesyn leaves a net into register and macro data pins unbuffered
    # whatever its fan-out, unless pin_trees is set. The level book's row
    # address went to over 160 macro pins on one cell that way and counted as
    # 13.6 ns, so we buffer such nets from the same fan-out limit as the rest.
    env = dict(os.environ,
               SYNTH_TOP=args.top, SYNTH_FILELIST=args.filelist, SYNTH_STD_LIBS=args.std_libs,
               SYNTH_MACRO_LIBS=args.macro_libs, SYNTH_SDC=args.analysis_sdc, SYNTH_RESET=args.reset,
               SYNTH_DONT_USE=args.dont_use, SYNTH_THREADS=str(args.jobs),
               SYNTH_KEEP=" ".join(args.units), SYNTH_KEEP_IN_PLACE="1", SYNTH_WORDS="0",
               SYNTH_PARAMETERS=" ".join(args.parameters),
               SYNTH_FIGURES=f"pin_trees {fanout_limit(args.analysis_sdc)}")
    env.pop("PORT_BUDGETS", None)
    run_gatesyn(["gatesyn", "tools/synth.tcl", folder], os.path.join(folder, "synth.log"), env)
    return os.path.join(folder, args.top + ".v")


def time_units(args, modules, folder, period):
    env = dict(os.environ, SYNTH_STD_LIBS=args.std_libs, SYNTH_MACRO_LIBS=args.macro_libs)

    def one(unit):
        netlist = os.path.join(folder, unit + ".v")
        with open(netlist, "w", encoding="utf-8") as handle:
            handle.write(modules[unit] + "\n")
        files = []
        for paths in ("registered", "through"):
            times = os.path.join(folder, f"{unit}.{paths}")
            run_gatesyn(["gatesyn", "tools/port_times.tcl", netlist, unit, str(int(period)), paths, times],
                        os.path.join(folder, f"{unit}.{paths}.log"), env)
            files.append(times)
        return unit, read_times(files, period)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        return dict(pool.map(one, args.units))


# Budgets

class Budget:
    """Latest arrival allowed at the driver's side of each net, in ps."""

    def __init__(self, boundaries, times, figures):
        self.period = figures["clock_period"]
        self.margin = figures["boundary_margin"]
        self.figures = figures
        self.nets = boundaries.nets()
        self.times = times
        self.net_of_output = {}
        self.net_of_input = {}
        for net, (driver, readers) in self.nets.items():
            if driver[0] == "unit":
                self.net_of_output[(driver[1], driver[2])] = net
            for reader in readers:
                if reader[0] == "unit":
                    self.net_of_input[(reader[1], reader[2])] = net

    def internal(self, net):
        driver, readers = self.nets[net]
        return driver[0] == "unit" and any(reader[0] == "unit" for reader in readers)

    def through_pairs(self, unit):
        """(input bit, output bit, time through) of one unit. The shorter of
        the two ports' worst paths through the unit bounds the path between
        them."""
        _, through, inputs = self.times[unit]
        pairs = []
        for output, bits in inputs.items():
            for bit in bits:
                spent = [value for value in (through.get(bit), through.get(output)) if value is not None]
                if len(spent) == 2:
                    pairs.append((bit, output, min(spent) + THROUGH_WIRES))
        return pairs

    def solve(self):
        period, margin = self.period, self.margin
        input_max = self.figures["input_delay_max"]
        output_max = self.figures["output_delay_max"]
        earliest, latest = {}, {}
        early_from, late_to = {}, {}
        forward, backward = {}, {}
        for unit in self.times:
            for bit_in, bit_out, spent in self.through_pairs(unit):
                forward.setdefault((unit, bit_in), []).append((bit_out, spent))
                backward.setdefault((unit, bit_out), []).append((bit_in, spent))

        # Own register times of each side
        for net, (driver, readers) in self.nets.items():
            if driver[0] == "unit":
                registered = self.times[driver[1]][0].get(driver[2])
                earliest[net] = 0.0 if registered is None else registered
                early_from[net] = ("register", driver[1], driver[2])
            elif driver[0] == "block":
                earliest[net] = input_max
                early_from[net] = ("block", driver[1])
            else:
                earliest[net] = 0.0
                early_from[net] = ("constant",)
            latest[net] = float("inf")
            late_to[net] = ("open",)
            for reader in readers:
                if reader[0] == "block":
                    limit = period - output_max
                    if limit < latest[net]:
                        latest[net], late_to[net] = limit, ("block", reader[1])
                else:
                    spent = self.times[reader[1]][0].get(reader[2])
                    if spent is not None and period - margin - spent < latest[net]:
                        latest[net] = period - margin - spent
                        late_to[net] = ("register", reader[1], reader[2])

        # Paths through units, as many rounds as there are nets in a chain
        for _ in range(len(self.nets) + 1):
            changed = False
            for net, (driver, readers) in self.nets.items():
                if driver[0] == "unit":
                    for bit_in, spent in backward.get((driver[1], driver[2]), []):
                        source = self.net_of_input.get((driver[1], bit_in))
                        if source is None:
                            continue
                        arrival = earliest[source] + (margin if self.internal(source) else 0.0) + spent
                        if arrival > earliest[net] + 1e-6:
                            earliest[net], early_from[net] = arrival, ("through", source, driver[1], bit_in)
                            changed = True
                for reader in readers:
                    if reader[0] != "unit":
                        continue
                    for bit_out, spent in forward.get((reader[1], reader[2]), []):
                        sink = self.net_of_output.get((reader[1], bit_out))
                        if sink is None or latest[sink] == float("inf"):
                            continue
                        need = latest[sink] - (margin if self.internal(net) else 0.0) - spent
                        if need < latest[net] - 1e-6:
                            latest[net], late_to[net] = need, ("through", sink, reader[1], reader[2])
                            changed = True
            if not changed:
                break
        else:
            raise BudgetError("paths through units form a loop")
        self.earliest, self.latest = earliest, latest
        self.early_from, self.late_to = early_from, late_to

        # The midpoint keeps every step of a chain in order, as both ends do.
        # Where a path misses, each side takes a share of the shortfall by the
        # time it spends, so that a side that is only a register keeps its own
        # time and the miss shows in the unit with the logic.
        self.arrival = {}
        for net in self.nets:
            early = earliest[net]
            late = latest[net] if latest[net] != float("inf") else period - margin
            if early <= late:
                arrival = (early + late) / 2
            else:
                driver_spent = max(early, 1.0)
                reader_spent = max(period - margin - late, 1.0)
                arrival = early - (early - late) * driver_spent / (driver_spent + reader_spent)
            self.arrival[net] = float(int(arrival))

    def hop(self, net, reader):
        driver = self.nets[net][0]
        start = f"{driver[1]} {driver[2]}" if driver[0] == "unit" else f"block input {driver[1]}"
        return f"{start} -> {reader}"

    def chain(self, net):
        """Ports of the worst path through a net, start first."""
        hops = []
        cursor, reader = net, None
        while True:
            origin = self.early_from[cursor]
            if origin[0] != "through":
                start = f"{origin[1]} register" if origin[0] == "register" else None
                break
            hops.insert(0, (origin[1], f"{origin[2]} {origin[3]}"))
            cursor = origin[1]
        cursor = net
        end = None
        while True:
            target = self.late_to[cursor]
            if target[0] == "through":
                hops.append((cursor, f"{target[2]} {target[3]}"))
                cursor = target[1]
                continue
            if target[0] == "register":
                hops.append((cursor, f"{target[1]} {target[2]}"))
                end = f"{target[1]} register"
            elif target[0] == "block":
                hops.append((cursor, f"block output {target[1]}"))
            else:
                hops.append((cursor, "the wire margin"))
            break
        steps = [start] if start else []
        steps += [self.hop(hop_net, hop_reader) for hop_net, hop_reader in hops]
        if end:
            steps.append(end)
        return ", ".join(steps)

    def write(self, folder):
        """One constraint file per unit."""
        figures = self.figures
        lines = {unit: [] for unit in self.times}
        for net, (driver, readers) in sorted(self.nets.items()):
            internal = self.internal(net)
            if driver[0] == "unit":
                if internal:
                    late = self.period - self.arrival[net]
                    early = figures["boundary_output_min"]
                else:
                    late, early = figures["output_delay_max"], figures["output_delay_min"]
                clock = BOUNDARY_CLOCK if internal else BLOCK_CLOCK
                lines[driver[1]].append(("output", "max", late, clock, driver[2]))
                lines[driver[1]].append(("output", "min", early, clock, driver[2]))
            for reader in readers:
                if reader[0] != "unit":
                    continue
                if internal:
                    late, early = self.arrival[net] + self.margin, figures["boundary_input_min"]
                elif driver[0] == "block":
                    late, early = figures["input_delay_max"], figures["input_delay_min"]
                else:
                    late, early = 0.0, 0.0
                clock = BOUNDARY_CLOCK if internal else BLOCK_CLOCK
                lines[reader[1]].append(("input", "max", late, clock, reader[2]))
                lines[reader[1]].append(("input", "min", early, clock, reader[2]))
        paths = {}
        for unit, entries in lines.items():
            path = os.path.join(folder, unit + ".sdc")
            with open(path, "w", encoding="utf-8") as handle:
                for kind, bound, value, clock, bit in entries:
                    handle.write(f"set_{kind}_delay -{bound} {value:.0f} -clock {clock} [get_ports {{{bit}}}]\n")
            paths[unit] = path
        return paths


# Check

def read_budget_file(path):
    budgets = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            match = BUDGET_LINE.match(line.strip())
            if not match:
                raise BudgetError(f"{path}:{number}: line not understood")
            kind, bound, value, clock, bit = match.groups()
            key = (kind, bound, bit)
            if key in budgets:
                raise BudgetError(f"{path}:{number}: {bit} has a second {kind} {bound} delay")
            budgets[key] = (float(value), clock)
    return budgets


def check(boundaries, figures, folder, units):
    """Problems of the budget files against the netlist's boundaries."""
    period = figures["clock_period"]
    margin = figures["boundary_margin"]
    skew = figures["boundary_skew"]

    budgets = {}
    problems = []
    for unit in units:
        path = os.path.join(folder, unit + ".sdc")
        if not os.path.isfile(path):
            problems.append(f"no budget file for {unit}")
            continue
        budgets[unit] = read_budget_file(path)

    def figure(unit, kind, bound, bit):
        entry = budgets.get(unit, {}).get((kind, bound, bit))
        if entry is None:
            problems.append(f"{unit} {bit} has no {kind} {bound} delay")
            return None
        value, clock = entry
        if clock != BOUNDARY_CLOCK:
            problems.append(f"{unit} {bit}: {kind} {bound} delay between units is not on {BOUNDARY_CLOCK}")
        return value

    boundaries_checked = 0
    for net, (driver, readers) in sorted(boundaries.nets().items()):
        for reader in readers:
            if driver[0] != "unit" or reader[0] != "unit":
                continue
            boundaries_checked += 1
            late_out = figure(driver[1], "output", "max", driver[2])
            early_out = figure(driver[1], "output", "min", driver[2])
            late_in = figure(reader[1], "input", "max", reader[2])
            early_in = figure(reader[1], "input", "min", reader[2])
            if None in (late_out, early_out, late_in, early_in):
                continue
            name = f"{driver[1]} {driver[2]} to {reader[1]} {reader[2]}"
            if late_out + late_in < period + margin:
                problems.append(f"{name}: {late_out:.0f} + {late_in:.0f} ps is below "
                                f"{period + margin:.0f} ps")
            if early_out + early_in > -skew:
                problems.append(f"{name}: minimum delays {early_out:.0f} + {early_in:.0f} ps "
                                f"are above {-skew:.0f} ps")
    if not boundaries_checked:
        problems.append("no boundary between units found")
    return boundaries_checked, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--build", required=True, help="folder for the budget files")
    parser.add_argument("--top", default="tio_obt")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--sdc", required=True, help="unit constraints that state the figures")
    parser.add_argument("--analysis-sdc", required=True, help="constraints of the block synthesis")
    parser.add_argument("--std-libs", required=True)
    parser.add_argument("--macro-libs", required=True)
    parser.add_argument("--dont-use", required=True)
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--parameters", nargs="*", default=[], help="NAME=VALUE for the top, where it has NAME")
    args = parser.parse_args()

    folder = os.path.abspath(args.build)
    timing = os.path.join(folder, "timing")
    os.makedirs(timing, exist_ok=True)
    try:
        figures = sdc_figures(args.sdc)
        netlist = synthesize(args, timing)
        modules = read_modules(netlist)
        for unit in args.units + [args.top]:
            if unit not in modules:
                raise BudgetError(f"module {unit} not in {netlist}")
        boundaries = Boundaries(modules, args.top, args.units, args.clock)
        budget = Budget(boundaries, time_units(args, modules, timing, figures["clock_period"]), figures)
        budget.solve()
        budget.write(folder)
        missed = []
        with open(os.path.join(folder, "boundaries.txt"), "w", encoding="utf-8") as table:
            table.write("net driver readers earliest latest arrival\n")
            for net, (driver, readers) in sorted(budget.nets.items()):
                names = ",".join(":".join(reader[1:]) for reader in readers)
                table.write(f"{net} {':'.join(driver[1:]) or 'constant'} {names or '-'} "
                            f"{budget.earliest[net]:.0f} {budget.latest[net]:.0f} {budget.arrival[net]:.0f}\n")
                if budget.earliest[net] > budget.latest[net]:
                    missed.append(net)
        checked, problems = check(boundaries, figures, folder, args.units)
    except (BudgetError, OSError, subprocess.TimeoutExpired) as error:
        print(f"budgets: {error}", file=sys.stderr)
        with open(os.path.join(folder, "check.txt"), "w", encoding="utf-8") as status:
            status.write(f"error {error}\n")
        return 1

    print(f"Port budgets: {checked} boundaries between units, period {figures['clock_period']:.0f} ps, "
          f"margin {figures['boundary_margin']:.0f} ps")
    for problem in problems:
        print(f"    {problem}")
    paths = []
    if missed:
        print(f"{len(missed)} nets between units on paths that miss the period by the synthesis times:")
        worst = {}
        for net in missed:
            steps = budget.chain(net)
            worst[steps] = max(worst.get(steps, 0.0), budget.earliest[net] - budget.latest[net])
        for steps, short in sorted(worst.items(), key=lambda item: -item[1]):
            paths.append(f"{short:.0f} ps short: {steps}")
        for line in paths:
            print(f"    {line}")
    with open(os.path.join(folder, "check.txt"), "w", encoding="utf-8") as status:
        status.write(f"boundaries {checked}\n")
        status.write(f"rule_problems {len(problems)}\n")
        status.write(f"missed_nets {len(missed)}\n")
        for line in problems + paths:
            status.write(f"note {line}\n")
    if problems:
        return 1
    return 2 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
