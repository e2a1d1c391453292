#!/usr/bin/env python3
"""Es/N0 accuracy of a top-level statistics run, from the report and STAT lines of its log."""

import argparse
import math
import re
import sys

REPORT = re.compile(r"\] report (\d+) type \d+ status (\d+) .* esn0 (-?\d+) ")
STAT = re.compile(r"^STAT report (\d+) Es/N0 (-?\d+) expected (-?\d+)")
LIMIT_DB = 0.5


def percentile95(values):
    ordered = sorted(values)
    return ordered[(95 * len(ordered) + 99) // 100 - 1]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", nargs="+")
    parser.add_argument("--from-db", type=float, default=0.0,
                        help="lowest Es/N0 that is judged, for example the decoding threshold")
    arguments = parser.parse_args(argv)
    failed = False
    for path in arguments.log:
        status = {}
        errors = {}
        with open(path) as log:
            for line in log:
                match = REPORT.search(line)
                if match:
                    status[int(match.group(1))] = int(match.group(2))
                    continue
                match = STAT.match(line)
                if match:
                    index, value, expected = (int(g) for g in match.groups())
                    truth = expected / 256
                    if status.get(index) == 0:
                        errors.setdefault(truth, []).append(value / 256 - truth)
        print(f"{path}: Es/N0 error of CRC-passing bursts, point, bursts, mean, 95th percentile of |error|")
        if not errors:
            print("  no CRC-passing burst with an Es/N0 statistic")
            failed = True

        # Judge every integer point from the lowest one up, so that a point without a passing
        # burst fails rather than dropping out of the table
        points = set(errors) | {float(point) for point in range(math.ceil(arguments.from_db), 16)}
        for truth in sorted(points):
            values = errors.get(truth, [])
            judged = arguments.from_db <= truth <= 15.0
            if not values:
                print(f"  {truth:5.1f} dB    0  no CRC-passing burst  MISS")
                failed = True
                continue
            mean = sum(values) / len(values)
            p95 = percentile95([abs(v) for v in values])
            miss = judged and (abs(mean) > LIMIT_DB or p95 > LIMIT_DB)
            failed |= miss
            note = "  MISS" if miss else ("" if judged else "  (not judged)")
            print(f"  {truth:5.1f} dB  {len(values):3d}  mean {mean:+.3f}  p95 {p95:.3f}{note}")
        if any(len(values) < 20 for values in errors.values()):
            print("  with fewer than 20 bursts at a point, its 95th percentile is its largest error")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
