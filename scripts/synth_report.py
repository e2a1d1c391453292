#!/usr/bin/env python3
"""Synthesis summary: area per unit, setup slack and the worst paths."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

PATH_COUNT = 20


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text.splitlines()


# Yosys statistics, one section a module and a hierarchy section
SECTION = re.compile(r"^=== (.+) ===$")
SKIPPED = re.compile(r"^(\|.*|\+-+.*|of which used for sequential elements: .*)$")
PREAMBLE = re.compile(r"^(Found gzip magic in file .*|\d+\. Printing statistics\.)$")
STAT_ROW = re.compile(r"^(\d+|-)\s+([0-9.eE+-]+|-)\s+(\S.*)$")
AREA_LINE = re.compile(r"^Chip area for (top )?module '\\?(.+)': ([0-9.eE+-]+)$")
MACRO = re.compile(r"^fake(ram|regfile)\S*$")
COUNTS = {"wires", "wire bits", "public wires", "public wire bits", "ports", "port bits", "memories",
          "memory bits", "processes"}


def parse_stat(lines):
    """Return each module's own cells, macros, area and submodules, and the checked totals."""
    modules, totals = {}, {}
    current, hierarchy, in_submodules = None, False, False
    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        if not line or SKIPPED.match(line) or (current is None and not hierarchy and PREAMBLE.match(line)):
            continue
        section, area, row = SECTION.match(line), AREA_LINE.match(line), STAT_ROW.match(line)
        if section:
            hierarchy = section.group(1) == "design hierarchy"
            current = None if hierarchy else section.group(1)
            in_submodules = False
            if current is not None:
                modules[current] = {"cells": 0, "macros": 0, "area": None, "children": Counter()}
        elif area and hierarchy:
            totals["area"] = float(area.group(3))
        elif area and current is not None:
            modules[current]["area"] = float(area.group(3))
        elif row and hierarchy:
            if row.group(3) == "cells":
                totals["cells"] = int(row.group(1))
        elif row and current is not None:
            count, words = row.group(1), row.group(3)
            module = modules[current]
            if words == "cells":
                module["cells"], in_submodules = int(count), False
            elif words == "submodules":
                in_submodules = True
            elif in_submodules:
                module["children"][words] += int(count)
            elif count == "-" and words not in COUNTS:
                raise ReportError(f"synth_stat.txt line {number}: cannot parse '{line}'")
            elif MACRO.match(words):
                module["macros"] += int(count)
        else:
            raise ReportError(f"synth_stat.txt line {number}: cannot parse '{line}'")
    for name, module in modules.items():
        if module["area"] is None:
            raise ReportError(f"synth_stat.txt: no area for module {name}")
    # A design flattened into one module has no hierarchy section, and its module is the total
    if not totals and len(modules) == 1:
        (only,) = modules.values()
        totals = {"cells": only["cells"], "area": only["area"]}
    for key in ("cells", "area"):
        if key not in totals:
            raise ReportError(f"synth_stat.txt: no total {key} in the hierarchy section")
    return modules, totals


def subtree(modules, name):
    """Cells, macros and area of a module and everything below it."""
    if name not in modules:
        raise ReportError(f"synth_stat.txt: module {name} is instantiated but not reported")
    module = modules[name]
    total = [module["cells"], module["macros"], module["area"]]
    for child, count in module["children"].items():
        for index, value in enumerate(subtree(modules, child)):
            total[index] += count * value
    return tuple(total)


# Top-level ports and instances from the netlist
MODULE_LINE = re.compile(r"^module\s+\\?(\S+)\s*\(")
INSTANCE_LINE = re.compile(r"^\s*\\?(\S+)\s+\\?(\S+)\s*\($")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;$")
FLATTENED = re.compile(r"^((?:[A-Za-z_]\w*(?:\[\d+\])?\.)+)")


def read_netlist(path, design):
    """Return the top module's ports (bit names) and its cells by instance name."""
    if not path.is_file():
        raise ReportError(f"missing netlist {path}")
    ports, instances, inside = {}, {}, False
    with path.open() as netlist:
        for line in netlist:
            module, port, instance = MODULE_LINE.match(line), PORT_LINE.match(line), INSTANCE_LINE.match(line)
            if module:
                inside = module.group(1) == design
            elif not inside:
                continue
            elif line.startswith("endmodule"):
                break
            elif port:
                direction, high, low, name = port.groups()
                if high is None:
                    ports[name] = direction
                    continue
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
            elif instance:
                instances[instance.group(2)] = instance.group(1)
    if not ports:
        raise ReportError(f"netlist {path}: top module {design} not found")
    return ports, instances


# Constraints as applied by the timer
DELAY_LINE = re.compile(r"^set_(input|output)_delay\s+\S+\s+-clock \[get_clocks \{\S+\}\]\s+(-min|-max)"
                        r"\s+-add_delay \[get_ports \{(.+)\}\]$")


def check_port_delays(lines, ports):
    """Every port but the clock needs its own minimum and maximum delay."""
    seen = {}
    for line in lines:
        match = DELAY_LINE.match(line.strip())
        for name in match.group(3).split() if match else []:
            name = name.strip("{}")
            targets = [name] if name in ports else [p for p in ports if p.startswith(name + "[")]
            if not targets:
                raise ReportError(f"sta_constraints.sdc: delay on unknown port {name}")
            for target in targets:
                seen.setdefault(target, set()).add(match.group(1, 2))
    missing = []
    for port, direction in ports.items():
        kind = "input" if direction == "input" else "output"
        if port != "i_clk" and seen.get(port, set()) != {(kind, "-min"), (kind, "-max")}:
            missing.append(port)
    if missing:
        raise ReportError(f"ports without separate minimum and maximum delays: {', '.join(missing[:10])}"
                          + (" ..." if len(missing) > 10 else ""))


# Timing summaries
SLACK_LINE = re.compile(r"^(worst slack|wns|tns) max (-?[0-9.]+)$")
PATH_ROW = re.compile(r"^(\S+) \(([^()]*)\)\s+(\S+) \(([^()]*)\)\s+(-?[0-9.]+)$")


def parse_summary(lines):
    values = {}
    for number, line in enumerate(lines, 1):
        match = SLACK_LINE.match(line.strip())
        if line.strip() and not match:
            raise ReportError(f"sta_summary.txt line {number}: cannot parse '{line.strip()}'")
        if match:
            values[match.group(1)] = float(match.group(2))
    for key in ("worst slack", "wns", "tns"):
        if key not in values:
            raise ReportError(f"sta_summary.txt: no {key} line")
    return values


def parse_paths(lines, name, allow_empty=False):
    paths, empty = [], False
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line or set(line) == {"-"} or line.startswith("Startpoint"):
            continue
        match = PATH_ROW.match(line)
        if line == "No paths found." and allow_empty:
            empty = True
        elif match:
            paths.append((match.group(1), match.group(3), float(match.group(5))))
        else:
            raise ReportError(f"{name} line {number}: cannot parse '{line}'")
    if not paths and not empty:
        raise ReportError(f"{name}: no paths")
    return paths


def check_failing(failing, summary):
    """The failing endpoints must add up to the timer's TNS."""
    total = sum(slack for _, _, slack in failing)
    if abs(total - summary["tns"]) > 1.0 + 0.01 * len(failing):
        raise ReportError(f"sta_failing.txt: {len(failing)} endpoints add up to {total:.1f} ps,"
                          f" the timer's TNS is {summary['tns']:.1f} ps")
    if failing and abs(min(slack for _, _, slack in failing) - summary["wns"]) > 0.01:
        raise ReportError("sta_failing.txt: worst endpoint differs from the timer's WNS")


# Path ends by unit
BIT_SUFFIX = re.compile(r"(\[\d+\])*(\$_\w+)?(/\w+)?$")


def unit_name(path):
    """Top-level unit of a hierarchical name: the first instance, with its generate block."""
    parts = path.split("/")[0].split(".")
    for index, part in enumerate(parts):
        if part.startswith("u_"):
            return ".".join(parts[: index + 1])
    return parts[0]


def unit_of(pin, ports):
    """Unit that holds a path end, or the port group for a port."""
    if pin in ports:
        return "(port)"
    return unit_name(pin) if "/" in pin or "." in pin else "(top)"


def register_of(pin):
    """Register name of a path end without its bit index, flop type and pin."""
    if "/" not in pin and "." not in pin:
        return BIT_SUFFIX.sub("", pin)
    return BIT_SUFFIX.sub("", pin) or pin


def print_area(design, modules, totals, instances, flattened):
    total_cells, total_macros, total_area = subtree(modules, design)
    if total_cells != totals["cells"] or abs(total_area - totals["area"]) > 0.01 * totals["area"]:
        raise ReportError(f"units add up to {total_cells} cells and {total_area:.0f} um^2, the report"
                          f" gives {totals['cells']} and {totals['area']:.0f}")
    units = {}
    for instance, module in instances.items():
        unit = units.setdefault(unit_name(instance), [0, 0, 0.0])
        for index, value in enumerate(subtree(modules, module)):
            unit[index] += value
    top = modules[design]
    rows = [(name + (" *" if name in flattened else ""), *unit) for name, unit in sorted(units.items())]
    rows += [("(top level) *", top["cells"], top["macros"], top["area"]),
             ("total", total_cells, total_macros, total_area)]
    print(f"\nCells and area per unit of {design}")
    print(f"{'Unit':<28} {'Cells':>10} {'Macros':>7} {'Area (um^2)':>12}")
    for name, cells, macros, area in rows:
        print(f"{name:<28} {cells:>10,} {macros:>7,} {area:>12,.0f}")
    if flattened:
        print("* Logic of these units outside their kept modules was flattened into the top level"
              " and is counted there (named cells in brackets):")
        for name, count in sorted(flattened.items()):
            print(f"  {name} ({count:,})")


def print_timing(summary, paths, failing, ports):
    print("\nSetup at the slow corner, data pins only")
    print(f"WNS {summary['wns']:.1f} ps, TNS {summary['tns']:.1f} ps,"
          f" worst slack {summary['worst slack']:.1f} ps, {len(failing):,} failing endpoints")

    paths = sorted(paths, key=lambda path: path[2])[:PATH_COUNT]
    print(f"\nWorst {len(paths)} paths")
    print(f"{'Slack (ps)':>10}  {'Start unit':<20} {'End unit':<20} Startpoint -> Endpoint")
    for start, end, slack in paths:
        print(f"{slack:>10.1f}  {unit_of(start, ports):<20} {unit_of(end, ports):<20} {start} -> {end}")

    if not failing:
        return
    groups = {}
    for start, end, slack in failing:
        groups.setdefault(unit_of(end, ports), []).append((start, end, slack))
    print("\nFailing endpoints by end unit")
    print(f"{'End unit':<20} {'WNS (ps)':>9} {'TNS (ps)':>12} {'Endpoints':>9}  Most common start -> end")
    for unit, group in sorted(groups.items(), key=lambda item: min(p[2] for p in item[1])):
        pairs = Counter((register_of(start), register_of(end)) for start, end, _ in group)
        (start, end), count = pairs.most_common(1)[0]
        print(f"{unit:<20} {min(p[2] for p in group):>9.1f} {sum(p[2] for p in group):>12.1f}"
              f" {len(group):>9,}  {start} -> {end} ({count:,})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", default="pbd_top")
    parser.add_argument("--build", required=True, type=Path)
    args = parser.parse_args()

    build = args.build
    base = Path("asap7") / args.design / "base"
    try:
        print(f"report: reading {build}")
        modules, totals = parse_stat(read_report(build / "reports" / base / "synth_stat.txt"))
        ports, cells = read_netlist(build / "results" / base / "1_2_yosys.v", args.design)
        instances = {name: module for name, module in cells.items() if module in modules}
        flattened = Counter(unit_name(name) for name in cells
                            if name not in instances and FLATTENED.match(name))
        check_port_delays(read_report(build / "sta_constraints.sdc"), ports)
        summary = parse_summary(read_report(build / "sta_summary.txt"))
        paths = parse_paths(read_report(build / "sta_paths.txt"), "sta_paths.txt")
        failing = parse_paths(read_report(build / "sta_failing.txt"), "sta_failing.txt", allow_empty=True)
        check_failing(failing, summary)
        print_area(args.design, modules, totals, instances, flattened)
        print_timing(summary, paths, failing, ports)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
