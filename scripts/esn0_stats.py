#!/usr/bin/env python3
"""Es/N0 accuracy of the top-level sweeps, from each case's expectations and its log."""

import argparse
import math
import os
import re
import sys

EXPECT = re.compile(r"^R (\d+) \d+ [0-9a-f]+ \d+ \d+ -?\d+ \d+ 1 (-?\d+) (-?\d+) ")
REPORT = re.compile(r"^\[\d+\] report (\d+) type \d+ status (\d+) carrier \d+ tag [0-9a-f]+ seq -?\d+ "
                    r"iter \d+ esn0 -?\d+ uw \d+ freq -?\d+ timing -?\d+ latency \d+ bytes \d+$")
STAT = re.compile(r"^STAT report (\d+) (Es/N0|frequency|timing) (-?\d+) expected (-?\d+)$")
LIMIT_DB = 0.5
POINTS = range(0, 16)


class LogError(Exception):
    pass


def percentile95(values):
    ordered = sorted(values)
    return ordered[math.ceil(0.95 * len(ordered)) - 1]


def truths(path):
    """True Es/N0 of every burst, the centre of the model's symmetric bound, by report index."""
    result = {}
    with open(path) as expect:
        for line in expect:
            fields = line.split()
            if not fields or fields[0] != "R" or len(fields) > 8 and fields[8] == "0":
                continue
            match = EXPECT.match(line)
            if not match:
                raise LogError(f"{path}: unparsed line: {line.strip()}")
            low, high = int(match.group(2)), int(match.group(3))
            result[int(match.group(1))] = (low + high) / 512
    return result


def read_log(path):
    """Status and reported Es/N0 of every report in a log, in dB."""
    status, estimate, centre = {}, {}, {}
    with open(path) as log:
        for line in log:
            line = line.rstrip("\n")
            if line.startswith("STAT"):
                match = STAT.match(line)
                if not match:
                    raise LogError(f"{path}: unparsed line: {line}")
                if match.group(2) == "Es/N0":
                    estimate[int(match.group(1))] = int(match.group(3)) / 256
                    centre[int(match.group(1))] = int(match.group(4)) / 256
            elif re.match(r"^\[\d+\] report ", line):
                match = REPORT.match(line)
                if not match:
                    raise LogError(f"{path}: unparsed line: {line}")
                status[int(match.group(1))] = int(match.group(2))
    return status, estimate, centre


def judge(name, build):
    """Print one sweep's table and return True when every point meets both statistics."""
    truth = truths(os.path.join(build, "cases", name, "expect.txt"))
    status, estimate, centre = read_log(os.path.join(build, name + ".log"))
    if any(truth.get(index) != value for index, value in centre.items()):
        raise LogError("the log's expected Es/N0 values differ from the case's")
    print(f"{name}: point, bursts sent, CRC pass, CRC fail, no Es/N0, mean error, p95 of |error|")
    met = True
    for point in POINTS:
        bursts = [index for index, value in truth.items() if value == point]
        errors = [estimate[index] - point for index in bursts if index in estimate]
        passes = sum(status.get(index) == 0 for index in bursts)
        fails = sum(status.get(index) == 1 for index in bursts)
        unreported = len(bursts) - len(errors)
        if errors:
            mean = sum(errors) / len(errors)
            p95 = percentile95([abs(error) for error in errors])
            figures = f"mean {mean:+.3f}  p95 {p95:.3f}"
        else:
            mean = p95 = math.inf
            figures = "no estimate"
        miss = not bursts or unreported > 0 or abs(mean) > LIMIT_DB or p95 > LIMIT_DB
        met &= not miss
        print(f"  {point:2d} dB  {len(bursts):3d}  pass {passes:3d}  fail {fails:3d}  none {unreported:3d}  "
              f"{figures}{'  MISS' if miss else ''}", flush=True)
    others = sorted({value for value in truth.values() if value not in POINTS})
    if others:
        print(f"  bursts at Es/N0 outside the judged points: {others}")
        met = False
    return met


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/tests/top", help="top-level build folder with cases/ and logs")
    parser.add_argument("names", nargs="+", help="sweep test names")
    arguments = parser.parse_args(argv)
    met = True
    for name in arguments.names:
        try:
            met &= judge(name, arguments.build)
        except (OSError, LogError) as error:
            print(f"{name}: {error}")
            met = False
    print("Es/N0 target met" if met else "Es/N0 target missed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
