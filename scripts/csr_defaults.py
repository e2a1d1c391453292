#!/usr/bin/env python3
"""Write the reset values of the matched filter and 16APSK registers as a SystemVerilog package."""

import math
import sys

import numpy as np

ROLL_OFF = 0.25
SAMPLES_PER_SYMBOL = 2
TAPS = 17
TAP_ONE = 1 << 15
APSK_TABLES = 16
APSK_RATIO = 2.85
RATIO_ONE = 1 << 12


def rrc(time, beta):
    if abs(time) < 1e-12:
        return 1.0 - beta + 4.0 * beta / math.pi
    if abs(abs(4.0 * beta * time) - 1.0) < 1e-12:
        return beta / math.sqrt(2.0) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * beta))
                                        + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
    numerator = (math.sin(math.pi * time * (1 - beta))
                 + 4 * beta * time * math.cos(math.pi * time * (1 + beta)))
    return numerator / (math.pi * time * (1 - (4 * beta * time) ** 2))


def matched_filter_taps():
    offsets = np.arange(-(TAPS // 2), TAPS // 2 + 1) / SAMPLES_PER_SYMBOL
    taps = np.array([rrc(t, ROLL_OFF) for t in offsets])
    taps /= math.sqrt(np.sum(taps ** 2))
    centre = TAPS // 2
    return [int(round(taps[centre + m] * TAP_ONE)) for m in range(centre + 1)]


def apsk_labels():
    # Quadrant bits (b2, b3) in Gray order, ring position bits (b0, b1) mirrored in odd quadrants
    quadrant_of = {(0, 0): 0, (0, 1): 1, (1, 1): 2, (1, 0): 3}
    labels = [0] * 16
    for value in range(16):
        b0, b1, b2, b3 = (value >> 3) & 1, (value >> 2) & 1, (value >> 1) & 1, value & 1
        quadrant = quadrant_of[(b2, b3)]
        if (b0, b1) == (1, 1):
            point = quadrant
        else:
            position = {(1, 0): 0, (0, 0): 1, (0, 1): 2}[(b0, b1)]
            if quadrant % 2 == 1:
                position = 2 - position
            point = 4 + 3 * quadrant + position
        labels[value] = point
    assert sorted(labels) == list(range(16))
    word = 0
    for value, point in enumerate(labels):
        word |= point << (4 * value)
    return word


def main():
    taps = matched_filter_taps()
    ratio = int(round(APSK_RATIO * RATIO_ONE))
    labels = apsk_labels()
    lines = [
        "// Register reset tables, written by scripts/csr_defaults.py",
        "",
        "package pbd_csr_defaults_pkg;",
        "",
        "  import pbd_pkg::*;",
        "",
        f"  // Root-raised cosine, roll-off {ROLL_OFF}, {SAMPLES_PER_SYMBOL} samples per symbol,"
        " unit energy, Q1.15, tap 0 at the centre",
        "  localparam logic [MF_UNIQUE_TAPS-1:0][MF_TAP_W-1:0] MF_TAPS_RESET = {",
    ]
    lines.append("    " + ", ".join(f"16'h{taps[m] & 0xFFFF:04X}" for m in reversed(range(len(taps)))))
    lines += [
        "  };",
        "",
        f"  // Ring ratio {APSK_RATIO} in Q4.12 and a quadrant-Gray label for every rate index",
        f"  localparam logic [15:0] APSK_RATIO_RESET = 16'h{ratio:04X};",
        f"  localparam logic [63:0] APSK_LABELS_RESET = 64'h{labels:016X};",
        "",
        "endpackage",
        "",
    ]
    output = sys.argv[1] if len(sys.argv) > 1 else "rtl/csr/pbd_csr_defaults_pkg.sv"
    with open(output, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))
    print(f"taps {taps}, ratio {ratio:#06x}, labels {labels:#018x} -> {output}")


if __name__ == "__main__":
    main()
