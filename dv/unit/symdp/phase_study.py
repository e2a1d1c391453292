# Floating-point study of the pilot phase estimate

import argparse
import math
import sys

import numpy as np

QPSK = np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / math.sqrt(2)
GAMMA = 2.75
INNER = math.sqrt(16.0 / (4.0 + 12.0 * GAMMA ** 2))
PSK8 = np.exp(1j * math.pi / 4 * np.arange(8))
APSK16 = np.concatenate([INNER * np.exp(1j * (math.pi / 4 + np.arange(4) * math.pi / 2)),
                         GAMMA * INNER * np.exp(1j * (math.pi / 12 + np.arange(12) * math.pi / 6))])
GAIN_SEGMENTS = 31

# Burst formats of the top-level cases: UW length, pilot pitch, pilot length, data symbols
POINTS = [
    ("loss qpsk_r12", (128, 200, 4, 1000), QPSK, 2.7),
    ("loss apsk16_r34", (128, 200, 4, 334), APSK16, 11.3),
    ("apsk_operating_points rate 0.9", (64, 64, 4, 340), APSK16, 15.5),
    ("esn0_sweep_qpsk", (128, 200, 4, 1000), QPSK, 0.0),
    ("esn0_sweep_qpsk", (128, 200, 4, 1000), QPSK, 5.0),
    ("esn0_sweep_8psk", (128, 200, 4, 1000), PSK8, 4.0),
    ("esn0_sweep_8psk", (128, 200, 4, 1000), PSK8, 8.0),
    ("long_then_short short burst", (32, 50, 2, 100), QPSK, 14.0),
]

METHODS = ["linear", "alpha-beta", "refined", "lookahead", "smoother", "whole burst"]

# Symmetry order of each constellation for the decision-directed angle error
ORDER = {4: 4, 8: 8, 16: 12}


def layout(uw, pitch, pilots, data):
    kinds = [0] * uw
    blocks = [(0, uw)]
    left = data
    while left > 0:
        count = min(pitch, left)
        left -= count
        kinds += [1] * count
        blocks.append((len(kinds), pilots))
        kinds += [2] * pilots
    return np.array(kinds), blocks


def gains(segment):
    k = min(segment, GAIN_SEGMENTS) + 1
    return 2.0 * (2 * k - 1) / (k * (k + 1)), 6.0 / (k * (k + 1))


def wrap(x):
    return (x + math.pi) % (2 * math.pi) - math.pi


def coarse_frequency(z):
    # Data-aided frequency from the UW: periodogram peak with parabolic refinement
    size = 64 * len(z)
    spectrum = np.abs(np.fft.fft(z, size))
    k = int(np.argmax(spectrum))
    a, b, c = spectrum[k - 1], spectrum[k], spectrum[(k + 1) % size]
    f = (k + 0.5 * (a - c) / (a - 2 * b + c)) / size
    return f - 1.0 if f > 0.5 else f


def line_fit(centres, phases, weights):
    a = np.vstack([np.ones_like(centres), centres]).T * np.sqrt(weights)[:, None]
    return np.linalg.lstsq(a, phases * np.sqrt(weights), rcond=None)[0]


def estimate(method, centres, measured, weights, blocks, total):
    """Phase for every symbol from the block phases, the UW first."""
    phase = np.zeros(total)
    phase[:blocks[0][1]] = measured[0]

    # Run the tracker and unwrap the measurements along it
    track = [(measured[0], 0.0)]
    unwrapped = [measured[0]]
    for i in range(1, len(blocks)):
        distance = centres[i] - centres[i - 1]
        phi, slope = track[-1]
        predicted = phi + slope * distance
        error = wrap(measured[i] - predicted)
        alpha, beta = gains(i)
        track.append((predicted + alpha * error, slope + beta * error / distance))
        unwrapped.append(predicted + error)
    unwrapped = np.array(unwrapped)

    previous = measured[0]
    for i in range(1, len(blocks)):
        n = np.arange(blocks[i - 1][0] + blocks[i - 1][1], blocks[i][0] + blocks[i][1])
        if method == "linear":
            closing = previous + wrap(measured[i] - previous)
            phase[n] = previous + (closing - previous) * (n - centres[i - 1]) / (centres[i] - centres[i - 1])
            previous = closing
        elif method == "alpha-beta":
            phi, slope = track[i]
            phase[n] = phi + slope * (n - centres[i])
        else:
            last = len(blocks) if method == "whole burst" else min(i + 2, len(blocks))
            fit = line_fit(centres[:last], unwrapped[:last], weights[:last])
            phase[n] = fit[0] + fit[1] * n
    return phase


def refinement(derotated, kinds, blocks, order):
    """Mean decision-directed angle error over the data of each pilot period."""
    correction = np.zeros(len(kinds))
    for i in range(1, len(blocks)):
        n = np.arange(blocks[i - 1][0] + blocks[i - 1][1], blocks[i][0] + blocks[i][1])
        data = n[kinds[n] == 1]
        error = wrap(order * np.angle(derotated[data]) - (0.0 if order == 8 else math.pi)) / order
        correction[n] = np.mean(error)
    return correction


def refinement_gain(constellation, esn0_db, offset_degrees, rng, trials=2000, data=200):
    """Mean segment correction for a common phase offset, as a fraction of the offset."""
    order = ORDER[len(constellation)]
    n0 = 10 ** (-esn0_db / 10)
    kinds = np.ones(data, dtype=int)
    blocks = [(0, 0), (data, 0)]
    total = 0.0
    for _ in range(trials):
        symbols = constellation[rng.integers(0, len(constellation), data)]
        noise = (rng.standard_normal(data) + 1j * rng.standard_normal(data)) * math.sqrt(n0 / 2)
        received = symbols * np.exp(1j * math.radians(offset_degrees)) + noise
        total += refinement(received, kinds, blocks, order)[0]
    return math.degrees(total / trials) / offset_degrees


def run(fmt, constellation, esn0_db, trials, rng, offset):
    uw, pitch, pilots, data = fmt
    kinds, blocks = layout(uw, pitch, pilots, data)
    total = len(kinds)
    n = np.arange(total)
    n0 = 10 ** (-esn0_db / 10)
    error = {m: 0.0 for m in METHODS}
    reference = 0.0
    for _ in range(trials):
        symbols = constellation[rng.integers(0, len(constellation), total)]
        symbols[kinds == 2] = (1 + 1j) / math.sqrt(2)
        symbols[:uw] = QPSK[rng.integers(0, 4, uw)]
        phase0 = rng.uniform(-math.pi, math.pi)
        frequency = rng.uniform(-offset, offset)
        noise = (rng.standard_normal(total) + 1j * rng.standard_normal(total)) * math.sqrt(n0 / 2)
        received = symbols * np.exp(1j * (phase0 + 2 * math.pi * frequency * n)) + noise
        true_phase = received * np.exp(-1j * (phase0 + 2 * math.pi * frequency * n))
        corrected = received * np.exp(-2j * math.pi * coarse_frequency(received[:uw] * np.conj(symbols[:uw])) * n)
        centres = np.array([2.0 * b + length - 1 for b, length in blocks]) / 2.0
        weights = np.array([float(length) for _, length in blocks])
        measured = np.array([np.angle(np.sum(corrected[b:b + length] * np.conj(symbols[b:b + length])))
                             for b, length in blocks])
        data_mask = kinds == 1
        reference += np.mean(np.abs(true_phase[data_mask] - symbols[data_mask]) ** 2)
        for m in METHODS:
            base = {"refined": "alpha-beta", "smoother": "lookahead"}.get(m, m)
            phase = estimate(base, centres, measured, weights, blocks, total)
            if m in ("refined", "smoother"):
                phase += refinement(corrected * np.exp(-1j * phase), kinds, blocks, ORDER[len(constellation)])
            derotated = corrected * np.exp(-1j * phase)
            error[m] += np.mean(np.abs(derotated[data_mask] - symbols[data_mask]) ** 2)
    return {m: 10 * math.log10(error[m] / reference) for m in METHODS}


def main():
    parser = argparse.ArgumentParser(description="Compare pilot phase estimates on the top-level burst formats")
    parser.add_argument("--trials", type=int, default=300)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--offset", type=float, default=0.025, help="frequency offset bound, cycles a symbol")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    print("phase_study: mean segment correction over 200 data symbols for a 4-degree offset, fraction of it")
    for name, constellation, esn0_db in [("QPSK", QPSK, 2.7), ("8PSK", PSK8, 6.0), ("16APSK", APSK16, 11.3),
                                         ("16APSK", APSK16, 15.5)]:
        print("{:34s} {:7.1f}  {:11.3f}".format(name, esn0_db, refinement_gain(constellation, esn0_db, 4.0, rng)))
        sys.stdout.flush()
    print("phase_study: error vector magnitude loss against true-phase symbols, dB, {} bursts a point".format(
        args.trials))
    print("{:34s} {:>7s}  ".format("point", "Es/N0") + "  ".join("{:>11s}".format(m) for m in METHODS))
    for name, fmt, constellation, esn0_db in POINTS:
        loss = run(fmt, constellation, esn0_db, args.trials, rng, args.offset)
        print("{:34s} {:7.1f}  ".format(name, esn0_db) + "  ".join("{:11.3f}".format(loss[m]) for m in METHODS))
        sys.stdout.flush()


if __name__ == "__main__":
    main()
