#!/usr/bin/env python3
"""Layout summary of one routed unit: area, cells, timing at both corners, DRC and antennas."""

import argparse
import re
import sys
from pathlib import Path

import synth_report


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text.splitlines()


# Summary written by syn/asap7/pnr_report.tcl
CHECKS = [(check, corner) for corner in ("WC", "BC") for check in ("max", "min")]
SUMMARY_KEYS = {"cells", "macros", "routed"} | {f"{check} {corner} {figure}" for check, corner in CHECKS
                                                for figure in ("worst slack", "tns")}
SUMMARY_LINE = re.compile(r"^(" + "|".join(sorted(SUMMARY_KEYS)) + r") (-?[0-9.]+)$")


def parse_summary(lines):
    values = {}
    for number, line in enumerate(lines, 1):
        match = SUMMARY_LINE.match(line.strip())
        if not match:
            raise ReportError(f"pnr_summary.txt line {number}: cannot parse '{line}'")
        values[match.group(1)] = float(match.group(2))
    missing = SUMMARY_KEYS - values.keys()
    if missing:
        raise ReportError(f"pnr_summary.txt: no {', '.join(sorted(missing))}")
    return values


# Flow logs
AREA_LINE = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
VIOLATIONS_LINE = re.compile(r"^\[INFO DRT-\d+\]\s+Number of violations = (\d+)\.$")
ANTENNA_LINE = re.compile(r"^\[INFO ANT-0002\] Found (\d+) net violations\.$")


def last_match(lines, pattern, name):
    found = [pattern.match(line.strip()) for line in lines]
    found = [match for match in found if match]
    if not found:
        raise ReportError(f"{name}: no line matching '{pattern.pattern}'")
    return found[-1]


def worst_path(lines, name):
    """Start, end and slack of the first path of a timing report."""
    fields = {}
    for line in lines:
        line = line.strip()
        for key in ("Startpoint", "Endpoint"):
            if line.startswith(key + ":") and key not in fields:
                fields[key] = line.split(":", 1)[1].strip()
        match = re.match(r"^(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", line)
        if match and "slack" not in fields:
            fields["slack"] = float(match.group(1))
    if len(fields) != 3:
        raise ReportError(f"{name}: no complete worst path")
    return fields


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True)
    parser.add_argument("--build", required=True, type=Path)
    args = parser.parse_args()

    build = args.build
    logs = build / "logs" / "asap7" / args.design / "base"
    try:
        print(f"report: reading {build}")
        summary = parse_summary(read_report(build / "pnr_summary.txt"))
        area = last_match(read_report(logs / "6_report.log"), AREA_LINE, "6_report.log")
        drc = int(last_match(read_report(logs / "5_2_route.log"), VIOLATIONS_LINE, "5_2_route.log").group(1))
        antennas = int(last_match(read_report(logs / "5_2_route.log"), ANTENNA_LINE, "5_2_route.log").group(1))
        paths = {}
        for check, corner in CHECKS:
            name = f"pnr_{'setup' if check == 'max' else 'hold'}_path_{corner}.txt"
            paths[check, corner] = worst_path(read_report(build / name), name)

        # Require separate port delays in the constraints of the routed unit, whose ports are
        # those of its synthesized netlist
        ports, _ = synth_report.read_netlist(build / "results" / "asap7" / args.design / "base" / "1_2_yosys.v",
                                             args.design)
        synth_report.check_port_delays(synth_report.read_lines(build / "pnr_constraints.sdc"), ports,
                                       "pnr_constraints.sdc")
    except (ReportError, synth_report.ReportError) as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    rows = [
        ("Area (um^2)", f"{float(area.group(1)):,.0f}"),
        ("Utilization (%)", area.group(2)),
        ("Cells", f"{summary['cells']:,.0f}"),
        ("Macros", f"{summary['macros']:,.0f}"),
        ("Every net routed", "yes" if summary["routed"] else "no"),
    ]
    for check, corner in CHECKS:
        name = "Setup" if check == "max" else "Hold"
        rows.append((f"{name} WNS at {corner} (ps)", f"{min(summary[f'{check} {corner} worst slack'], 0.0):.1f}"))
        rows.append((f"{name} TNS at {corner} (ps)", f"{summary[f'{check} {corner} tns']:.1f}"))
    rows += [
        ("DRC violations", f"{drc}"),
        ("Antenna violations (nets)", f"{antennas}"),
    ]
    print(f"\nLayout of {args.design}")
    for label, value in rows:
        print(f"{label:<28} {value:>12}")
    print()
    for (check, corner), path in paths.items():
        name = "setup" if check == "max" else "hold"
        print(f"Worst {name} path at {corner}, slack {path['slack']:.1f} ps: {path['Startpoint']} -> {path['Endpoint']}")

    # Judge against the layout target
    misses = []
    if not summary["routed"]:
        misses.append("unrouted nets")
    if drc:
        misses.append(f"{drc} DRC violations")
    for check, corner in CHECKS:
        if summary[f"{check} {corner} worst slack"] < 0:
            misses.append(f"negative {'setup' if check == 'max' else 'hold'} slack at {corner}")
    if misses:
        print(f"\nreport: {args.design} misses the layout target: {', '.join(misses)}")
        return 1
    print(f"\nreport: {args.design} meets the layout target")
    return 0


if __name__ == "__main__":
    sys.exit(main())
