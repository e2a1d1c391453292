#!/usr/bin/env python3
"""Es/N0 estimator curves for bursts whose codeword does not converge."""

import argparse
import math

import numpy as np

import demap_model

DB = 10 / math.log(10)


def apsk_points(gamma):
    inner = 4 / np.sqrt(4 + 12 * gamma ** 2)
    points = [inner * np.exp(1j * (np.pi / 4 + p * np.pi / 2)) for p in range(4)]
    points += [gamma * inner * np.exp(1j * (np.pi / 12 + p * np.pi / 6)) for p in range(12)]
    return np.array(points)


def constellation(name):
    """QPSK, 8PSK or 16APSK:<ring ratio>, with the modulation code and Q4.12 ratio."""
    if name == "qpsk":
        return np.exp(1j * (np.pi / 4 + np.pi / 2 * np.arange(4))), 0, 11674
    if name == "8psk":
        return np.exp(1j * np.pi / 4 * np.arange(8)), 1, 11674
    gamma = float(name.split(":")[1])
    return apsk_points(gamma), 2, int(round(gamma * 4096))


def blind_db(received, points, table):
    """Decision-directed ratio through the design's bias table, in floating point."""
    decided = points[np.argmin(np.abs(received[..., None] - points) ** 2, axis=-1)]
    correlation = np.sqrt(2) * np.real(received * np.conj(decided)).sum(axis=-1)
    power = (np.abs(received) ** 2).sum(axis=-1)
    energy = (np.abs(decided) ** 2).sum(axis=-1)
    measured = 10 * np.log10(correlation ** 2 / np.maximum(2 * energy * power - correlation ** 2, 1e-12))
    index = np.clip(np.floor(measured * 16), 0, 511).astype(int)
    return np.array(table)[index] / 256


def m2m4_db(received, kurtosis):
    m2 = (np.abs(received) ** 2).mean(axis=-1)
    m4 = (np.abs(received) ** 4).mean(axis=-1)
    signal = np.sqrt(np.maximum(2 * m2 ** 2 - m4, 1e-12) / (2 - kurtosis))
    return 10 * np.log10(signal / np.maximum(m2 - signal, 1e-9))


def known_db(received, known):
    amplitude = np.real(received * np.conj(known)).mean(axis=-1)
    power = (np.abs(received) ** 2).mean(axis=-1)
    return 10 * np.log10(np.maximum(amplitude, 1e-6) ** 2 / np.maximum(power - amplitude ** 2, 1e-9))


def combined_db(blind, known, data, count, modulation):
    """The design's weighting in floating point: weight 1 / (1 + 2^x) on the known-symbol value."""
    spread = np.array(demap_model.package_table(["qpsk_spread", "psk8_spread", "apsk16_spread"][modulation]))
    index = np.clip(np.floor((blind + 8) * 4), 0, 127).astype(int)
    x = math.log2(data) - math.log2(count) + spread[index] / 4096
    weight = 1 / (1 + 2 ** x)
    return blind + weight * (known - blind)


def fisher(points, esn0_db, rng, samples=400_000):
    """Per-symbol Fisher information of (A, N0) for unknown equally likely points, by Monte Carlo."""
    n0 = 10 ** (-esn0_db / 10)
    sent = points[rng.integers(0, len(points), samples)]
    received = sent + np.sqrt(n0 / 2) * (rng.normal(size=samples) + 1j * rng.normal(size=samples))
    residual = received[:, None] - points[None, :]
    log_weight = -np.abs(residual) ** 2 / n0
    log_weight -= log_weight.max(axis=1, keepdims=True)
    weight = np.exp(log_weight)
    weight /= weight.sum(axis=1, keepdims=True)
    score_a = (weight * 2 * np.real(residual * np.conj(points[None, :]))).sum(axis=1) / n0
    score_n = -1 / n0 + (weight * np.abs(residual) ** 2).sum(axis=1) / n0 ** 2
    return np.cov(np.vstack([score_a, score_n]), bias=True), n0


def crb_db(points, esn0_db, data, known, rng):
    """Smallest standard deviation in dB of an unbiased estimate of A^2 / N0 over the data
    symbols (points unknown) and the known symbols."""
    blind, n0 = fisher(points, esn0_db, rng)
    aided = np.array([[2 / n0, 0.0], [0.0, 1 / n0 ** 2]])
    gradient = np.array([2.0, -1 / n0])
    return DB * math.sqrt(gradient @ np.linalg.solve(data * blind + known * aided, gradient))


def bursts(points, esn0_db, count, data, known, rng):
    """Data and known symbols of bursts with a gain error up to 10%."""
    n0 = 10 ** (-esn0_db / 10)
    gain = rng.uniform(0.9, 1.1, (count, 1))
    sent = points[rng.integers(0, len(points), (count, data))]
    symbols = np.exp(1j * (np.pi / 4 + np.pi / 2 * rng.integers(0, 4, (count, known))))

    def noise(shape):
        return np.sqrt(n0 / 2) * (rng.normal(size=shape) + 1j * rng.normal(size=shape))

    return gain * (sent + noise(sent.shape)), symbols, gain * (symbols + noise(symbols.shape))


def measured_db(points, labels, esn0_db, rng, symbols=200_000):
    """Blind and decoder-aided measured ratios of a long burst, as the design's table script
    simulates them, with every bit decoded as sent."""
    n0 = 10 ** (-esn0_db / 10)
    mapped = points[np.array(labels)]
    values = rng.integers(0, 16, symbols)
    received = mapped[values] + np.sqrt(n0 / 2) * (rng.normal(size=symbols) + 1j * rng.normal(size=symbols))
    distance = np.abs(received[:, None] - mapped[None, :]) ** 2
    decided = mapped[np.argmin(distance, axis=1)]
    correlation = np.sum(np.sqrt(2) * np.real(received * np.conj(decided)))
    power = np.sum(np.abs(received) ** 2)
    energy = np.sum(np.abs(decided) ** 2)
    blind = 10 * np.log10(correlation ** 2 / (2 * energy * power - correlation ** 2))
    for bit in range(4):
        ones = np.array([(v >> (3 - bit)) & 1 for v in range(16)]) == 1
        metric = (distance[:, ones].min(axis=1) - distance[:, ~ones].min(axis=1)) / (2 * np.sqrt(2))
        wrong = (metric < 0) != (((values >> (3 - bit)) & 1) == 1)
        correlation -= 2 * np.sum(np.minimum(np.abs(metric[wrong]), 31 * n0 / (8 * np.sqrt(2))))
    aided = 10 * np.log10(max(correlation, 1e-9) ** 2 / (2 * energy * power - correlation ** 2))
    return blind, aided


def ring_study(points_db):
    """Measured minus true Es/N0 of 16APSK against the ring ratio and the labels."""
    reset = [5, 14, 8, 11, 4, 15, 9, 10, 6, 13, 7, 12, 0, 3, 1, 2]
    other = {"rate 3 labels": [12, 14, 15, 13, 4, 0, 8, 10, 2, 6, 7, 3, 11, 9, 1, 5],
             "rate 9 labels": [1, 7, 0, 13, 2, 4, 15, 5, 9, 12, 14, 3, 8, 6, 10, 11]}
    print("16APSK measured minus true Es/N0 in dB, blind and decoder-aided, at " +
          " ".join(f"{p:g}" for p in points_db) + " dB")
    for gamma in (2.0, 2.125, 2.25, 2.5, 2.75, 2.85, 3.0, 3.5, 3.875, 4.0):
        rng = np.random.default_rng(3)
        rows = [measured_db(apsk_points(gamma), reset, p, rng) for p in points_db]
        print(f"  ring ratio {gamma:5.3f}  blind " + " ".join(f"{b - p:+.2f}" for (b, _), p in zip(rows, points_db))
              + "  aided " + " ".join(f"{a - p:+.2f}" for (_, a), p in zip(rows, points_db)), flush=True)
    for name, labels in other.items():
        rng = np.random.default_rng(3)
        rows = [measured_db(apsk_points(2.85), labels, p, rng) for p in points_db]
        print(f"  {name}, ring ratio 2.85, aided " + " ".join(f"{a - p:+.2f}" for (_, a), p in zip(rows, points_db)))


def statistics(errors):
    return f"{errors.mean():+.2f} {np.percentile(np.abs(errors), 95):.2f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--data", type=int, default=1000)
    parser.add_argument("--uw", type=int, default=64)
    parser.add_argument("--pitch", type=int, default=64)
    parser.add_argument("--block", type=int, default=4)
    parser.add_argument("--modulations", nargs="+", default=["qpsk", "8psk", "16apsk:2.85"])
    parser.add_argument("--points", nargs="+", type=float, default=[float(p) for p in range(16)])
    parser.add_argument("--rings", action="store_true", help="measured curves against ring ratio and labels")
    args = parser.parse_args()
    if args.rings:
        ring_study(args.points)
        return
    count = args.uw + -(-args.data // args.pitch) * args.block
    print(f"{args.bursts} bursts a point, {args.data} data symbols, {count} UW and pilot symbols")
    print("Each estimator: mean error and 95th percentile of |error| in dB. CRB: standard deviation")
    print("in dB allowed by the Cramer-Rao bound and 1.96 times it.")
    for name in args.modulations:
        rng = np.random.default_rng(11)
        points, modulation, ratio = constellation(name)
        kurtosis = np.mean(np.abs(points) ** 4)
        table = demap_model.blind_table(modulation, ratio)
        print(f"{name}")
        print("  Es/N0   blind        M2M4         known        combined     CRB")
        for esn0_db in args.points:
            received, symbols, observed = bursts(points, esn0_db, args.bursts, args.data, count, rng)
            blind = blind_db(received, points, table)
            known = known_db(observed, symbols)
            combined = combined_db(blind, known, args.data, count, modulation)
            bound = crb_db(points, esn0_db, args.data, count, rng)
            print(f"  {esn0_db:4.1f}    {statistics(blind - esn0_db)}   "
                  f"{statistics(m2m4_db(received, kurtosis) - esn0_db)}   {statistics(known - esn0_db)}   "
                  f"{statistics(combined - esn0_db)}   {bound:.2f} {1.96 * bound:.2f}", flush=True)


if __name__ == "__main__":
    main()
