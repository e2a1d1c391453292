#!/usr/bin/env python3
"""Write pbd_demap_tables_pkg.sv, the demapper's constant tables."""

import math
import sys
from pathlib import Path

RECIP_BITS = 8
LOG_BITS = 8
LOG_FRACTION = 16
ESN0_STEPS_PER_DB = 16
ESN0_ENTRIES = 512
TRUE_DB_MIN = -6.0
TRUE_DB_MAX = 40.0
AIDED_OFFSET_DB = 8
LLR_MAX = 31
RING_STEPS = 9
RING_MIN = 2.0
RING_STEP = 0.25
SPREAD_STEPS_PER_DB = 4
SPREAD_ENTRIES = 128
WEIGHT_ENTRIES = 256
WEIGHT_STEPS_PER_OCTAVE = 16
WEIGHT_ONE = 4096
SEGMENT = 16
DB = 10 / math.log(10)


def qpsk_measured_db(true_db):
    """Decision-directed Es/N0 of QPSK for an infinite burst: (sum|I|+|Q|)^2 against total power."""
    n0 = 10 ** (-true_db / 10)
    sigma = math.sqrt(n0 / 2)
    amplitude = 1 / math.sqrt(2)
    ratio = amplitude / sigma
    folded = (sigma * math.sqrt(2 / math.pi) * math.exp(-ratio * ratio / 2)
              + amplitude * math.erf(ratio / math.sqrt(2)))
    signal = 2 * folded * folded
    return 10 * math.log10(signal / (1 + n0 - signal))


def qpsk_correction():
    grid = [TRUE_DB_MIN + 0.001 * k for k in range(int((TRUE_DB_MAX - TRUE_DB_MIN) / 0.001) + 1)]
    measured = [qpsk_measured_db(t) for t in grid]
    table = []
    position = 0
    for index in range(ESN0_ENTRIES):
        x = (index + 0.5) / ESN0_STEPS_PER_DB
        if x <= measured[0]:
            true_db = grid[0]
        elif x >= measured[-1]:
            true_db = x
        else:
            while measured[position + 1] < x:
                position += 1
            span = measured[position + 1] - measured[position]
            true_db = grid[position] + 0.001 * (x - measured[position]) / span
        table.append(int(round(true_db * 256)))
    return table


APSK_GAMMA = 11674 / 4096
APSK_LABELS = [5, 14, 8, 11, 4, 15, 9, 10, 6, 13, 7, 12, 0, 3, 1, 2]


def apsk16_points(gamma=APSK_GAMMA):
    import numpy as np
    inner = 4 / np.sqrt(4 + 12 * gamma ** 2)
    points = [inner * np.exp(1j * (np.pi / 4 + p * np.pi / 2)) for p in range(4)]
    points += [gamma * inner * np.exp(1j * (np.pi / 12 + p * np.pi / 6)) for p in range(12)]
    return np.array(points)


def simulated_correction(points, seed=1, symbols=100_000, fine=False):
    """No closed form exists for 8PSK or 16APSK, so the measured curve comes from a seeded NumPy
    simulation of the decision-directed sums, deciding on the nearest point."""
    import numpy as np
    rng = np.random.default_rng(seed)
    grid = np.arange(TRUE_DB_MIN, TRUE_DB_MAX + 0.05, 0.1)
    if fine:
        grid = np.concatenate([np.arange(TRUE_DB_MIN, 20.0, 0.1), np.arange(20.0, TRUE_DB_MAX + 0.05, 0.5)])
    measured = []
    for true_db in grid:
        n0 = 10 ** (-true_db / 10)
        sent = points[rng.integers(0, len(points), symbols)]
        noise = np.sqrt(n0 / 2) * (rng.normal(size=symbols) + 1j * rng.normal(size=symbols))
        received = sent + noise
        metric = 2 * np.real(received[:, None] * np.conj(points[None, :])) - np.abs(points[None, :]) ** 2
        decided = points[np.argmax(metric, axis=1)]
        correlation = np.sqrt(2) * np.real(received * np.conj(decided))
        c_sum = correlation.sum()
        p_sum = np.sum(np.abs(received) ** 2)
        e_sum = np.sum(np.abs(decided) ** 2)
        measured.append(10 * np.log10(c_sum ** 2 / (2 * e_sum * p_sum - c_sum ** 2)))
    measured = np.maximum.accumulate(np.array(measured))
    x = (np.arange(ESN0_ENTRIES) + 0.5) / ESN0_STEPS_PER_DB
    table = np.interp(x, measured, grid, left=grid[0])
    table = np.where(x > measured[-1], x, table)
    return [int(round(v * 256)) for v in table]


def aided_correction(points, labels, seed=2, symbols=200_000):
    """Data-aided curve of 8PSK or 16APSK. The correlation of the decided points is corrected
    bit by bit with the max-log metric of every bit that disagrees with the sent one, as the
    decoder-aided estimate does. Multi-bit errors and ring changes leave a bias, which is
    measured here."""
    import numpy as np
    rng = np.random.default_rng(seed)
    order = len(points)
    bits = order.bit_length() - 1
    mapped = points[np.array(labels)]
    grid = np.arange(-6.0, 30.05, 0.1)
    measured = []
    for true_db in grid:
        n0 = 10 ** (-true_db / 10)
        values = rng.integers(0, order, symbols)
        noise = np.sqrt(n0 / 2) * (rng.normal(size=symbols) + 1j * rng.normal(size=symbols))
        received = mapped[values] + noise
        distance = np.abs(received[:, None] - mapped[None, :]) ** 2
        decided = mapped[np.argmin(distance, axis=1)]
        c_sum = np.sum(np.sqrt(2) * np.real(received * np.conj(decided)))
        p_sum = np.sum(np.abs(received) ** 2)
        e_sum = np.sum(np.abs(decided) ** 2)
        # Metric in correlation units: (d1^2 - d0^2) / (2 sqrt 2), clipped like a 6-bit LLR
        clip = LLR_MAX * n0 / (8 * np.sqrt(2))
        for bit in range(bits):
            ones = np.array([(v >> (bits - 1 - bit)) & 1 for v in range(order)]) == 1
            metric = (distance[:, ones].min(axis=1) - distance[:, ~ones].min(axis=1)) / (2 * np.sqrt(2))
            sent = ((values >> (bits - 1 - bit)) & 1) == 1
            wrong = (metric < 0) != sent
            c_sum -= 2 * np.sum(np.minimum(np.abs(metric[wrong]), clip))
        measured.append(10 * np.log10(c_sum ** 2 / (2 * e_sum * p_sum - c_sum ** 2)))
    measured = np.maximum.accumulate(np.array(measured))
    x = (np.arange(ESN0_ENTRIES) + 0.5) / ESN0_STEPS_PER_DB - AIDED_OFFSET_DB
    table = np.interp(x, measured, grid)
    return [int(round(v * 256)) for v in table]


def ring_ratio(step):
    return RING_MIN + RING_STEP * step


def blind_estimate_db(received, points, table):
    """Blind estimate of each burst (one per row) through a decision-directed table."""
    import numpy as np
    decided = points[np.argmin(np.abs(received[..., None] - points) ** 2, axis=-1)]
    correlation = np.sqrt(2) * np.real(received * np.conj(decided)).sum(axis=-1)
    power = (np.abs(received) ** 2).sum(axis=-1)
    energy = (np.abs(decided) ** 2).sum(axis=-1)
    measured = 10 * np.log10(correlation ** 2 / np.maximum(2 * energy * power - correlation ** 2, 1e-12))
    index = np.clip(np.floor(measured * ESN0_STEPS_PER_DB), 0, ESN0_ENTRIES - 1).astype(int)
    return np.array(table)[index] / 256


def known_spread(true_db):
    """Variance of the data-aided estimate in dB^2 times its symbol count."""
    return DB ** 2 * (1 + 2 * 10 ** (-true_db / 10))


def blind_spread(points, table, seed, data=1000, bursts=400):
    """Variance of the blind estimate in dB^2 times its symbol count, by the index of the
    blind estimate (1/4 dB from -8 dB). Simulated at whole dB and interpolated."""
    import numpy as np
    rng = np.random.default_rng(seed)
    grid = np.arange(-6.0, 27.0, 1.0)
    spread = []
    for true_db in grid:
        n0 = 10 ** (-true_db / 10)
        sent = points[rng.integers(0, len(points), (bursts, data))]
        noise = np.sqrt(n0 / 2) * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
        estimate = blind_estimate_db(sent + noise, points, table)
        spread.append(np.mean((estimate - true_db) ** 2) * data)
    x = np.arange(SPREAD_ENTRIES) / SPREAD_STEPS_PER_DB - AIDED_OFFSET_DB + 0.5 / SPREAD_STEPS_PER_DB
    return np.interp(x, grid, np.array(spread)), x


def spread_table(points, table, seed):
    """Log2 of the known-symbol to blind spread ratio, in units of 2^-12."""
    import numpy as np
    spread, x = blind_spread(points, table, seed)
    ratio = np.log2(known_spread(x) / spread)
    return [int(round(v * 4096)) for v in ratio]


def weight_table():
    """Weight of the known-symbol estimate, 4096 / (1 + 2^x), for x from -8 in 1/16 steps."""
    x = [(k + 0.5) / WEIGHT_STEPS_PER_OCTAVE - 8 for k in range(WEIGHT_ENTRIES)]
    return [int(round(WEIGHT_ONE / (1 + 2 ** v))) for v in x]


def case_function(name, result, index_bits, values, signed=False):
    kind = "logic signed" if signed else "logic"
    lines = [f"  function automatic {kind} [15:0] {name}(input logic [{index_bits - 1}:0] index);",
             "    case (index)"]
    for index, value in enumerate(values):
        text = f"-16'sd{-value}" if value < 0 else f"16'{'s' if signed else ''}d{value}"
        lines.append(f"      {index_bits}'d{index}: return {text};")
    lines.append(f"      default: return {result};")
    lines.append("    endcase")
    lines.append("  endfunction")
    return "\n".join(lines)


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).with_name("pbd_demap_tables_pkg.sv")
    recip = [round(2 ** 23 / (256 + k)) for k in range(2 ** RECIP_BITS)]
    log2 = [round(math.log2(1 + k / 2 ** LOG_BITS) * 2 ** LOG_FRACTION) for k in range(2 ** LOG_BITS)]
    import numpy as np
    esn0 = qpsk_correction()
    psk8 = simulated_correction(np.exp(1j * np.pi / 4 * np.arange(8)))
    apsk16 = []
    for step in range(RING_STEPS):
        print(f"16APSK blind table, ring ratio {ring_ratio(step):.2f}")
        apsk16 += simulated_correction(apsk16_points(ring_ratio(step)), seed=20 + step, fine=True)
    print("spread tables")
    spread = [spread_table(np.exp(1j * (np.pi / 4 + np.pi / 2 * np.arange(4))), esn0, 31),
              spread_table(np.exp(1j * np.pi / 4 * np.arange(8)), psk8, 32),
              spread_table(apsk16_points(), apsk16[3 * ESN0_ENTRIES:4 * ESN0_ENTRIES], 33)]
    aided_x = [(k + 0.5) / ESN0_STEPS_PER_DB - AIDED_OFFSET_DB for k in range(ESN0_ENTRIES)]
    qpsk_aided = [int(round(v * 256)) for v in aided_x]
    gray8 = [0, 1, 3, 2, 7, 6, 4, 5]
    psk8_aided = aided_correction(np.exp(1j * np.pi / 4 * np.arange(8)), gray8)
    apsk16_aided = aided_correction(apsk16_points(), APSK_LABELS)
    text = [
        "// Demapper constant tables",
        "// Generated by rtl/demap/pbd_demap_tables.py. Edit the script, not this file.",
        "",
        "package pbd_demap_tables_pkg;",
        "",
        "  // Reciprocal 2^23 / (256 + index)",
        case_function("reciprocal", "'0", RECIP_BITS, recip),
        "",
        "  // Fraction log2(1 + index / 256) in units of 2^-16",
        case_function("log2_fraction", "'0", LOG_BITS, log2),
        "",
        f"  // Inverse 2^15 / index of the symbol count of a segment shorter than {SEGMENT}",
        case_function("segment_inverse", "'0", 4, [0] + [round(2 ** 15 / n) for n in range(1, SEGMENT)]),
        "",
        "  // QPSK Es/N0 in dB Q8.8 for a measured value of (index + 0.5) / 16 dB",
        case_function("qpsk_esn0", "'0", 9, esn0, signed=True),
        "",
        "  // 8PSK Es/N0 in dB Q8.8 for a measured value of (index + 0.5) / 16 dB",
        case_function("psk8_esn0", "'0", 9, psk8, signed=True),
        "",
        "  // 16APSK Es/N0 in dB Q8.8 for a measured value of (index + 0.5) / 16 dB, one table per",
        f"  // ring ratio {RING_MIN} + {RING_STEP} ring, each small enough to stay a ROM of its own",
        "\n\n".join(case_function(f"apsk16_esn0_ring{step}", "'0", 9,
                                  apsk16[step * ESN0_ENTRIES:(step + 1) * ESN0_ENTRIES], signed=True)
                    for step in range(RING_STEPS)),
        "",
        "  // Log2 of the known-symbol to blind spread ratio in units of 2^-12, for a blind",
        f"  // estimate of (index + 0.5) / {SPREAD_STEPS_PER_DB} - {AIDED_OFFSET_DB} dB",
        case_function("qpsk_spread", "'0", 7, spread[0], signed=True),
        "",
        case_function("psk8_spread", "'0", 7, spread[1], signed=True),
        "",
        f"  // Ring ratio {APSK_GAMMA:.4f}",
        case_function("apsk16_spread", "'0", 7, spread[2], signed=True),
        "",
        f"  // Weight of the known-symbol estimate in units of 2^-12, 1 / (1 + 2^x), for",
        f"  // x = (index + 0.5) / {WEIGHT_STEPS_PER_OCTAVE} - 8",
        case_function("known_weight", "'0", 8, weight_table()),
        "",
        f"  // Decoder-aided Es/N0 in dB Q8.8 for a measured value of (index + 0.5) / 16 - {AIDED_OFFSET_DB} dB",
        case_function("qpsk_aided_esn0", "'0", 9, qpsk_aided, signed=True),
        "",
        case_function("psk8_aided_esn0", "'0", 9, psk8_aided, signed=True),
        "",
        f"  // Ring ratio {APSK_GAMMA:.4f} and the default labels",
        case_function("apsk16_aided_esn0", "'0", 9, apsk16_aided, signed=True),
        "",
        "endpackage",
        "",
    ]
    out.write_text("\n".join(text))
    print(f"wrote {out}")


if __name__ == "__main__":
    main()
