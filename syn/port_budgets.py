#!/usr/bin/env python3
"""Port budgets between layout runs, written into the constraints.

Every unit is laid out in a run of its own, so a path between two units is
cut at the boundary. For every net between two runs this script picks one
boundary time: the driving run's output must have settled by it, and the
receiving run takes its input to arrive at it. Both runs then share exactly
one period less the setup uncertainty. The time is put halfway between the
latest arrival that the driving unit needs and the latest arrival that the
receiving unit can take, counting paths that cross a unit from an input to an
output, so the slack of a boundary is split evenly between its two runs.

The nets come from the elaborated top at each configuration given, with every
run's unit kept as a black box. The delays come from each run synthesized
under the budgets of the present table (ports.tsv of make budgets), so that
synthesis has already worked on the paths that the table makes tight. Each
make budgets moves every boundary towards the side with more slack, and a
few runs of it settle the table.
"""

import argparse
import collections
import json
import os
import re
import subprocess
import sys
import tempfile

# time from a register or to a register of the top's own logic
TOP_REGISTER = 150.0
# allowance for a mux or compare of the top's own between two units
TOP_LOGIC = 50.0
ITERATIONS = 200

REGISTER_CELLS = {"$dff", "$adff", "$sdff", "$dffe", "$sdffe", "$aldff", "$adffe", "$sdffce"}


def sdc_value(text, name):
    match = re.search(r"^set %s (\S+)" % name, text, re.M)
    if not match:
        sys.exit(f"port_budgets: no value of {name} in the constraints")
    return float(match.group(1))


def file_list(path):
    folder = os.path.dirname(path)
    names = []
    for line in open(path):
        line = line.split("//")[0].strip()
        if line:
            names.append(os.path.join(folder, line))
    return names


def top_nets(config, params, modules, files, yosys):
    """(driver, receiver, through_top_logic) of every bit between units."""
    with tempfile.TemporaryDirectory() as folder:
        netlist = os.path.join(folder, "top.json")
        script = os.path.join(folder, "top.ys")
        boxes = " ".join(f"--blackboxed-module {module}" for module in sorted(modules))
        overrides = " ".join(f"-G {param}" for param in params)
        with open(script, "w") as out:
            out.write(f"read_slang --top sk_acl_top {boxes} {overrides} {' '.join(files)}\n")
            out.write("hierarchy -top sk_acl_top\nflatten\nopt_clean\n")
            out.write(f"write_json {netlist}\n")
        result = subprocess.run([yosys, "-q", "-s", script], capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(netlist):
            sys.exit(f"port_budgets: the top at {config} did not elaborate\n{result.stdout}{result.stderr}")
        top = json.load(open(netlist))["modules"]["sk_acl_top"]

    drivers = {}
    readers = collections.defaultdict(list)
    for name, port in top["ports"].items():
        for bit in port["bits"]:
            if isinstance(bit, str):
                continue
            if port["direction"] == "input":
                drivers[bit] = ("port", name)
            else:
                readers[bit].append(("port", name))
    logic = {}
    for cell_name, cell in top["cells"].items():
        kind = cell["type"]
        directions = cell.get("port_directions", {})
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if kind in modules:
                    end = ("unit", kind, pin)
                elif kind in REGISTER_CELLS:
                    end = ("register",)
                else:
                    end = ("logic", cell_name)
                if directions.get(pin) == "output":
                    drivers[bit] = end
                else:
                    readers[bit].append(end)
        if kind.startswith("$") and kind not in REGISTER_CELLS:
            logic[cell_name] = [bit for pin, bits in cell["connections"].items()
                                if directions[pin] == "output" for bit in bits]

    nets = set()
    for bit, driver in drivers.items():
        if driver[0] == "logic":
            continue
        seen = set()
        stack = [(bit, False)]
        while stack:
            current, through_logic = stack.pop()
            if current in seen:
                continue
            seen.add(current)
            for reader in readers.get(current, []):
                if reader[0] == "logic":
                    stack.extend((out, True) for out in logic[reader[1]])
                else:
                    nets.add((driver, reader, through_logic))
    return nets


BEGIN = "# port budgets begin\n"
END = "# port budgets end\n"


def table_text(sdc):
    """The text of the table between its marker lines."""
    if sdc.count(BEGIN) != 1 or sdc.count(END) != 1 or sdc.index(BEGIN) > sdc.index(END):
        sys.exit("port_budgets: the constraints have no single table between its marker lines")
    return sdc[sdc.index(BEGIN) + len(BEGIN):sdc.index(END)]


def read_table(sdc):
    """Boundary times of the present table, by unit and port bus."""
    table = {}
    module = None
    for line in table_text(sdc).splitlines(keepends=True):
        opening = re.match(r"dict set port_budgets (\S+) \{", line)
        entry = re.match(r"\s+(\S+) (\d+)$", line)
        if opening:
            module = opening.group(1)
        elif line.startswith("}"):
            module = None
        elif entry and module:
            table[module, entry.group(1)] = float(entry.group(2))
        elif line.strip() and not line.startswith(("#", "set port_budgets")):
            sys.exit(f"port_budgets: unparsed line in the table: {line!r}")
    return table


def read_timing(folder, module, applied, end):
    """Per port bus: out arrival, in need and through delays, in ps."""
    arrival, need, through = {}, {}, collections.defaultdict(dict)
    path = os.path.join(folder, "ports.tsv")
    if not os.path.exists(path):
        sys.exit(f"port_budgets: no {path}")
    for line in open(path):
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 4:
            sys.exit(f"port_budgets: unparsed line in {path}: {line!r}")
        kind, bus, to, slack = fields
        slack = float(slack)
        if kind == "out":
            arrival[bus] = applied(module, bus) - slack
        elif kind == "in":
            need[bus] = end - applied(module, bus) - slack
        elif kind == "through":
            through[bus][to] = applied(module, to) - applied(module, bus) - slack
        else:
            sys.exit(f"port_budgets: unknown kind in {path}: {line!r}")
    return arrival, need, through


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--timing", required=True, help="folder of one ports.tsv per run")
    parser.add_argument("--run", action="append", required=True, help="RUN:MODULE")
    parser.add_argument("--config", action="append", required=True, help="NAME:PARAM=VALUE,...")
    parser.add_argument("--rtl", required=True, nargs="+", help="file lists")
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    sdc = open(args.sdc).read()
    period = sdc_value(sdc, "clock_period")
    end = period - sdc_value(sdc, "setup_uncertainty")
    port_max = period * sdc_value(sdc, "port_max_fraction")

    table = read_table(sdc)

    # boundary time under which a port was timed
    def applied(module, bus):
        if (module, bus) in table:
            return table[module, bus]
        return port_max if bus.startswith("i_") else end - port_max

    # worst delay of each unit port over the runs of its module
    arrival, need, through = {}, {}, {}
    modules = set()
    for entry in args.run:
        run, module = entry.split(":")
        modules.add(module)
        run_arrival, run_need, run_through = read_timing(os.path.join(args.timing, run), module, applied, end)
        for bus, delay in run_arrival.items():
            arrival[module, bus] = max(delay, arrival.get((module, bus), 0.0))
        for bus, delay in run_need.items():
            need[module, bus] = max(delay, need.get((module, bus), 0.0))
        for bus, targets in run_through.items():
            for to, delay in targets.items():
                key = (module, bus, to)
                through[key] = max(delay, through.get(key, 0.0))

    files = [name for listing in args.rtl for name in file_list(listing)]
    nets = set()
    for entry in args.config:
        name, _, params = entry.partition(":")
        nets |= top_nets(name, [p for p in params.split(",") if p], modules, files, args.yosys)

    # unit port buses and the ends that meet them
    sinks = collections.defaultdict(set)
    sources = collections.defaultdict(set)
    for driver, reader, through_logic in nets:
        source = (driver[1], driver[2]) if driver[0] == "unit" else driver
        sink = (reader[1], reader[2]) if reader[0] == "unit" else reader
        if driver[0] == "unit":
            sinks[source].add((sink, through_logic))
        if reader[0] == "unit":
            sources[sink].add((source, through_logic))
    crossings = collections.defaultdict(list)
    for (module, bus, to), delay in through.items():
        crossings[module, bus].append(((module, to), delay))

    def internal(end):
        return end == ("register",) or end[0] in modules

    outputs = sorted(port for port, ends in sinks.items() if any(internal(e) for e, _ in ends))
    inputs = sorted(port for port, ends in sources.items() if any(internal(e) for e, _ in ends))
    boundary = {port: end / 2 for port in outputs + inputs}
    feeding = collections.defaultdict(list)
    for port in sources:
        for to, delay in crossings.get(port, []):
            feeding[to].append((port, delay))

    def arrival_of(source):
        if source == ("register",):
            return TOP_REGISTER
        if source[0] == "port":
            return port_max
        return boundary.get(source, port_max)

    def deadline_of(sink):
        if sink == ("register",):
            return end - TOP_REGISTER
        if sink[0] == "port":
            return end - port_max
        latest = end - need.get(sink, 0.0)
        for to, delay in crossings.get(sink, []):
            latest = min(latest, deadline_output(to) - delay)
        return latest

    def deadline_output(port):
        if port in boundary:
            return boundary[port]
        return end - port_max

    for _ in range(ITERATIONS):
        for port in outputs:
            latest_arrival = arrival.get(port, 0.0)
            for input_port, delay in feeding[port]:
                latest_arrival = max(latest_arrival, boundary.get(input_port, port_max) + delay)
            deadline = min(deadline_of(sink) - (TOP_LOGIC if logic else 0.0)
                           for sink, logic in sinks[port])
            boundary[port] = (latest_arrival + deadline) / 2
        for port in inputs:
            boundary[port] = max(arrival_of(source) + (TOP_LOGIC if logic else 0.0)
                                 for source, logic in sources[port])

    # every constraint, with its slack
    worst = []
    for port in outputs:
        worst.append((boundary[port] - arrival.get(port, 0.0), f"{port[0]}.{port[1]} from its registers"))
        for sink, logic in sinks[port]:
            late = boundary[port] + (TOP_LOGIC if logic else 0.0) - boundary.get(sink, port_max)
            if sink[0] in modules and late > 0.5:
                worst.append((-late, f"{port[0]}.{port[1]} later than {sink[0]}.{sink[1]} takes it"))
    for port in list(sources):
        start = boundary.get(port, port_max)
        worst.append((end - need.get(port, 0.0) - start, f"{port[0]}.{port[1]} to its registers"))
        for to, delay in crossings.get(port, []):
            worst.append((deadline_output(to) - start - delay, f"{port[0]}.{port[1]} to {to[1]}"))
    worst.sort()
    for slack, what in worst[:15]:
        print(f"port_budgets: {slack:8.1f} ps  {what}")

    by_module = collections.defaultdict(dict)
    for port in outputs + inputs:
        by_module[port[0]][port[1]] = round(boundary[port])
    lines = ["set port_budgets [dict create]\n"]
    for module in sorted(by_module):
        lines.append(f"dict set port_budgets {module} {{\n")
        lines.extend(f"  {bus} {by_module[module][bus]}\n" for bus in sorted(by_module[module]))
        lines.append("}\n")
    old = table_text(sdc)
    with open(args.sdc, "w") as out:
        out.write(sdc.replace(BEGIN + old + END, BEGIN + "".join(lines) + END))
    return 0 if worst and worst[0][0] >= 0 else 1


if __name__ == "__main__":
    sys.exit(main())
