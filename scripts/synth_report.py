#!/usr/bin/env python3
"""Synthesis area and timing summary"""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

SECTION = re.compile(r"=== (.+) ===")
ROW = re.compile(r"(\d+|-)\s+([0-9.eE+-]+|-)\s+(\S.*)")
AREA = re.compile(r"Chip area for (?:top )?module '\\?(.+)': ([0-9.eE+-]+)")
IGNORED = re.compile(r"\||\+-+|of which used for sequential elements: |Found gzip magic in file "
                     r"|\d+\. Printing statistics\.$")
MACRO = re.compile(r"fake(ram|regfile)\S*")
COUNTS = {"wires", "wire bits", "public wires", "public wire bits", "ports", "port bits", "memories",
          "memory bits", "processes"}
MODULE = re.compile(r"module\s+\\?(\S+)\s*\(")
PORT = re.compile(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;")
INSTANCE = re.compile(r"\s*\\?(\S+)\s+\\?(\S+)\s*\(")
FLATTENED = re.compile(r"(?:[A-Za-z_]\w*(?:\[\d+\])?\.)+")
# Port delays as OpenSTA's write_sdc gives them, with or without a reference pin. A delay
# without -min or -max sets both limits to one value and is kept as such, so the port fails.
DELAY = re.compile(r"set_(input|output)_delay\s+-?[0-9.]+\s+-clock \[get_clocks \{\S+\}\]"
                   r"(?:\s+(-min|-max))?(?:\s+-add_delay)?(?:\s+-reference_pin \[get_pins \{[^{}]+\}\])?"
                   r"\s+\[get_ports \{([^{}]+)\}\]")
CONSTRAINT = re.compile(r"(current_design|create_clock|set_clock_uncertainty|set_propagated_clock)\s.*")
SLACK = re.compile(r"(worst slack|wns|tns) max (-?[0-9.]+)")
PATH = re.compile(r"(\S+) \([^()]*\)\s+(\S+) \([^()]*\)\s+(-?[0-9.]+)")
BIT_SUFFIX = re.compile(r"(\[\d+\])*(\$_\w+)?(/\w+)?$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file() or not path.read_text().strip():
        raise ReportError(f"missing or empty report {path}")
    return [line.strip() for line in path.read_text().splitlines()]


# Read each module's own cells, macros, area and submodules, and the hierarchy totals
def parse_stat(lines):
    modules, totals, module, listing = {}, {}, None, False
    for number, line in enumerate(lines, 1):
        section, area, row = SECTION.fullmatch(line), AREA.fullmatch(line), ROW.fullmatch(line)
        if not line or IGNORED.match(line):
            continue
        if section:
            module, listing = None, False
            if section[1] != "design hierarchy":
                module = modules[section[1]] = {"cells": 0, "macros": 0, "area": None, "children": Counter()}
        elif area:
            (totals if module is None else module)["area"] = float(area[2])
        elif row and module is None:
            if row[3] == "cells":
                totals["cells"] = int(row[1])
        elif row and row[3] == "cells":
            module["cells"], listing = int(row[1]), False
        elif row and row[3] == "submodules":
            listing = True
        elif row and listing:
            module["children"][row[3]] += int(row[1])
        elif row and (row[1] != "-" or row[3] in COUNTS):
            if MACRO.fullmatch(row[3]):
                module["macros"] += int(row[1])
        else:
            raise ReportError(f"synth_stat.txt line {number}: cannot parse '{line}'")
    for name, module in modules.items():
        if module["area"] is None:
            raise ReportError(f"synth_stat.txt: no area for module {name}")

    # Take the only module as the total of a design flattened into one module
    if not totals and len(modules) == 1:
        totals = {key: value for key, value in next(iter(modules.values())).items() if key in ("cells", "area")}
    if set(totals) != {"cells", "area"}:
        raise ReportError("synth_stat.txt: no total cells or area in the hierarchy section")
    return modules, totals


# Add up the cells, macros and area of a module and everything below it
def subtree(modules, name):
    if name not in modules:
        raise ReportError(f"synth_stat.txt: module {name} is instantiated but not reported")
    total = [modules[name]["cells"], modules[name]["macros"], modules[name]["area"]]
    for child, count in modules[name]["children"].items():
        total = [mine + count * theirs for mine, theirs in zip(total, subtree(modules, child))]
    return total


# Read the top module's port bits and its cells by instance name
def read_netlist(path, design):
    if not path.is_file():
        raise ReportError(f"missing netlist {path}")
    ports, instances, inside = {}, {}, False
    with path.open() as netlist:
        for line in netlist:
            line = line.rstrip()
            module, port, instance = MODULE.match(line), PORT.fullmatch(line), INSTANCE.fullmatch(line)
            if module:
                inside = module[1] == design
            elif not inside:
                continue
            elif line.startswith("endmodule"):
                break
            elif port and port[2] is None:
                ports[port[4]] = port[1]
            elif port:
                for bit in range(min(int(port[2]), int(port[3])), max(int(port[2]), int(port[3])) + 1):
                    ports[f"{port[4]}[{bit}]"] = port[1]
            elif instance:
                instances[instance[2]] = instance[1]
    if not ports:
        raise ReportError(f"netlist {path}: top module {design} not found")
    return ports, instances


# Require a minimum and a maximum delay of its own on every port but the clock
def check_port_delays(lines, ports, name="sta_constraints.sdc"):
    seen = {port: set() for port in ports}
    for number, line in enumerate(lines, 1):
        match = DELAY.fullmatch(line)
        if not match:
            if line and not line.startswith("#") and not CONSTRAINT.fullmatch(line):
                raise ReportError(f"{name} line {number}: cannot parse '{line}'")
            continue
        for port_name in match[3].split():
            targets = [port_name] if port_name in ports else [
                port for port in ports if port.startswith(port_name + "[")]
            if not targets:
                raise ReportError(f"{name}: delay on unknown port {port_name}")
            for target in targets:
                seen[target].add((match[1], match[2] or "both"))
    missing = [port for port, direction in ports.items() if port != "i_clk" and seen[port] != {
        ("input" if direction == "input" else "output", limit) for limit in ("-min", "-max")}]
    if missing:
        raise ReportError(f"ports without separate minimum and maximum delays: {', '.join(missing[:10])}"
                          + (" ..." if len(missing) > 10 else ""))


def parse_summary(lines):
    for number, line in enumerate(lines, 1):
        if line and not SLACK.fullmatch(line):
            raise ReportError(f"sta_summary.txt line {number}: cannot parse '{line}'")
    values = {match[1]: float(match[2]) for match in filter(None, map(SLACK.fullmatch, lines))}
    if set(values) != {"worst slack", "wns", "tns"}:
        raise ReportError("sta_summary.txt: no worst slack, wns or tns line")
    return values


def parse_paths(lines, name, allow_empty=False):
    paths = []
    for number, line in enumerate(lines, 1):
        match = PATH.fullmatch(line)
        if match:
            paths.append((match[1], match[2], float(match[3])))
        elif line and set(line) != {"-"} and not line.startswith("Startpoint") and not (
                allow_empty and line == "No paths found."):
            raise ReportError(f"{name} line {number}: cannot parse '{line}'")
    if not paths and not (allow_empty and "No paths found." in lines):
        raise ReportError(f"{name}: no paths")
    return paths


# Name the top-level unit of a path end, with its generate block, or the port group
def unit_name(path):
    parts = path.split("/")[0].split(".")
    return next((".".join(parts[:index + 1]) for index, part in enumerate(parts) if part.startswith("u_")), parts[0])


def unit_of(pin, ports):
    return "(port)" if pin in ports else unit_name(pin) if "." in pin.split("/")[0] else "(top)"


def print_area(design, modules, totals, instances, flattened):
    cells, macros, area = subtree(modules, design)
    if cells != totals["cells"] or abs(area - totals["area"]) > 0.01 * totals["area"]:
        raise ReportError(f"units add up to {cells} cells and {area:.0f} um^2, the report"
                          f" gives {totals['cells']} and {totals['area']:.0f}")
    units = {}
    for instance, module in instances.items():
        units[unit_name(instance)] = [mine + theirs for mine, theirs in
                                      zip(units.get(unit_name(instance), [0, 0, 0.0]), subtree(modules, module))]
    rows = [(name + (" *" if name in flattened else ""), *unit) for name, unit in sorted(units.items())]
    rows += [("(top level) *", *(modules[design][key] for key in ("cells", "macros", "area"))),
             ("total", cells, macros, area)]
    print(f"\nCells and area per unit of {design}")
    print(f"{'Unit':<28} {'Cells':>10} {'Macros':>7} {'Area (um^2)':>12}")
    for name, unit_cells, unit_macros, unit_area in rows:
        print(f"{name:<28} {unit_cells:>10,} {unit_macros:>7,} {unit_area:>12,.0f}")
    if flattened:
        print("* Logic of these units outside their kept modules was flattened into the top level"
              " and is counted there (named cells in brackets):")
        for name, count in sorted(flattened.items()):
            print(f"  {name} ({count:,})")


def print_timing(summary, paths, failing, ports):
    print("\nSetup at the slow corner, data pins only")
    print(f"WNS {summary['wns']:.1f} ps, TNS {summary['tns']:.1f} ps,"
          f" worst slack {summary['worst slack']:.1f} ps, {len(failing):,} failing endpoints")
    paths = sorted(paths, key=lambda path: path[2])[:20]
    print(f"\nWorst {len(paths)} paths")
    print(f"{'Slack (ps)':>10}  {'Start unit':<20} {'End unit':<20} Startpoint -> Endpoint")
    for start, end, slack in paths:
        print(f"{slack:>10.1f}  {unit_of(start, ports):<20} {unit_of(end, ports):<20} {start} -> {end}")
    if not failing:
        return

    # Group failing endpoints by end unit, with the most common pair of registers
    groups = {}
    for start, end, slack in failing:
        groups.setdefault(unit_of(end, ports), []).append((start, end, slack))
    print("\nFailing endpoints by end unit")
    print(f"{'End unit':<20} {'WNS (ps)':>9} {'TNS (ps)':>12} {'Endpoints':>9}  Most common start -> end")
    for unit, group in sorted(groups.items(), key=lambda item: min(path[2] for path in item[1])):
        pairs = Counter((BIT_SUFFIX.sub("", start) or start, BIT_SUFFIX.sub("", end) or end) for start, end, _ in group)
        (start, end), count = pairs.most_common(1)[0]
        print(f"{unit:<20} {min(path[2] for path in group):>9.1f} {sum(path[2] for path in group):>12.1f}"
              f" {len(group):>9,}  {start} -> {end} ({count:,})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", default="pbd_top")
    parser.add_argument("--build", required=True, type=Path)
    args = parser.parse_args()
    build, base = args.build, Path("asap7") / args.design / "base"
    try:
        print(f"report: reading {build}")
        modules, totals = parse_stat(read_lines(build / "reports" / base / "synth_stat.txt"))
        ports, cells = read_netlist(build / "results" / base / "1_2_yosys.v", args.design)
        instances = {name: module for name, module in cells.items() if module in modules}
        flattened = Counter(unit_name(name) for name in cells if name not in instances and FLATTENED.match(name))
        check_port_delays(read_lines(build / "sta_constraints.sdc"), ports)
        summary = parse_summary(read_lines(build / "sta_summary.txt"))
        paths = parse_paths(read_lines(build / "sta_paths.txt"), "sta_paths.txt")
        failing = parse_paths(read_lines(build / "sta_failing.txt"), "sta_failing.txt", allow_empty=True)

        # Require the failing endpoints to add up to the timer's totals
        total = sum(slack for _, _, slack in failing)
        if abs(total - summary["tns"]) > 1.0 + 0.01 * len(failing):
            raise ReportError(f"sta_failing.txt: {len(failing)} endpoints add up to {total:.1f} ps,"
                              f" the timer's TNS is {summary['tns']:.1f} ps")
        if failing and abs(min(slack for _, _, slack in failing) - summary["wns"]) > 0.01:
            raise ReportError("sta_failing.txt: worst endpoint differs from the timer's WNS")
        print_area(args.design, modules, totals, instances, flattened)
        print_timing(summary, paths, failing, ports)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    # Judge against the timing target, no negative slack
    if summary["worst slack"] < 0 or failing:
        print(f"\nreport: {args.design} misses timing before placement, WNS {summary['wns']:.1f} ps"
              f" on {len(failing):,} failing endpoints")
        return 1
    print(f"\nreport: {args.design} meets timing before placement, worst slack {summary['worst slack']:.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
