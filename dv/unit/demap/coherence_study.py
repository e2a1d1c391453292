#!/usr/bin/env python3
"""Es/N0 estimates of symbols with a slow residual phase and gain error."""

import argparse
import math

import numpy as np

import demap_model
import esn0_study

GRAY8 = [0, 1, 3, 2, 7, 6, 4, 5]
RESET_LABELS = [5, 14, 8, 11, 4, 15, 9, 10, 6, 13, 7, 12, 0, 3, 1, 2]


def labelled(name):
    """Points in label order, the bits a symbol, the modulation code and the Q4.12 ratio."""
    if name == "qpsk":
        return np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / np.sqrt(2), 2, 0, 11674
    if name == "8psk":
        return np.exp(1j * np.pi / 4 * np.array(GRAY8)), 3, 1, 11674
    gamma = float(name.split(":")[1])
    return esn0_study.apsk_points(gamma)[np.array(RESET_LABELS)], 4, 2, int(round(gamma * 4096))


def slow_walk(rng, count, length, rms):
    """Random walks with the mean removed, each scaled to the given rms over its burst."""
    walk = np.cumsum(rng.normal(size=(count, length)), axis=1)
    walk -= walk.mean(axis=1, keepdims=True)
    return walk * (rms / np.sqrt((walk ** 2).mean(axis=1, keepdims=True)))


def period_jitter(rng, count, kinds, rms):
    """Independent phase errors at the pilot blocks, interpolated linearly between them."""
    anchors = np.flatnonzero(np.diff(np.concatenate([[1], (kinds == 2).astype(int)])) == 1)
    anchors = np.concatenate([[0], anchors, [len(kinds) - 1]])
    values = rng.normal(scale=rms, size=(count, len(anchors)))
    return np.array([np.interp(np.arange(len(kinds)), anchors, row) for row in values])


def burst_layout(data, uw, pitch, block):
    kinds = [0] * uw
    remaining = data
    while remaining > 0:
        period = min(pitch, remaining)
        kinds += [1] * period + [2] * block
        remaining -= period
    return np.array(kinds)


def segment_fit(terms, energies, size, groups=None):
    """Energy of a complex gain fitted to every segment of size symbols (and to every group of
    points within it), and the number of fits."""
    count, length = terms.shape
    starts = np.arange(0, length, size)
    groups = np.zeros(terms.shape, int) if groups is None else groups
    fitted = np.zeros(count)
    fits = np.zeros(count)
    for group in np.unique(groups):
        mask = groups == group
        correlation = np.add.reduceat(np.where(mask, terms, 0), starts, axis=1)
        energy = np.add.reduceat(np.where(mask, energies, 0), starts, axis=1)
        used = energy > 0
        fitted += np.where(used, np.abs(correlation) ** 2 / np.where(used, energy, 1), 0).sum(axis=1)
        fits += used.sum(axis=1)
    return fitted, fits


def refit_correlation(terms, energies, power, size, groups=None):
    """Correlation that a single complex gain over the burst would need to leave the noise of the
    segment fits, whose bias of one complex dimension a fit is removed."""
    fitted, fits = segment_fit(terms, energies, size, groups)
    count = terms.shape[1]
    noise = (power - fitted / 2) * count / (count - fits)
    energy = energies.sum(axis=1)
    return np.sqrt(2 * energy * np.maximum(power - noise, 1e-12))


def ratio_db(correlation, power, energy):
    return 10 * np.log10(np.maximum(correlation, 1e-9) ** 2
                         / np.maximum(2 * energy * power - correlation ** 2, 1e-12))


def table_db(measured, table):
    index = np.clip(np.floor(measured * 16), 0, 511).astype(int)
    return np.array(table)[index] / 256


def estimates(name, esn0_db, args, rng):
    """Old and refitted decoder-aided, blind, known-symbol and combined estimates in dB."""
    points, bits, modulation, ratio = labelled(name)
    kinds = burst_layout(args.data, args.uw, args.pitch, args.block)
    length = len(kinds)
    count = args.bursts
    n0 = 10 ** (-esn0_db / 10)
    values = rng.integers(0, len(points), (count, length))
    sent = points[values]
    qpsk = np.exp(1j * (np.pi / 4 + np.pi / 2 * rng.integers(0, 4, (count, length))))
    sent = np.where(kinds == 1, sent, qpsk)
    noise = np.sqrt(n0 / 2) * (rng.normal(size=(count, length)) + 1j * rng.normal(size=(count, length)))
    gain = rng.uniform(0.9, 1.1, (count, 1))
    phase = slow_walk(rng, count, length, math.radians(args.phase))
    if args.jitter:
        phase += period_jitter(rng, count, kinds, math.radians(args.jitter))
    amplitude = 1 + slow_walk(rng, count, length, args.gain)
    received = gain * amplitude * (np.exp(1j * phase) * sent + noise)

    # Data symbols, decided points and decoder-corrected correlation
    data = received[:, kinds == 1]
    truth = values[:, kinds == 1]
    distance = np.abs(data[..., None] - points) ** 2
    decided = points[np.argmin(distance, axis=-1)]
    term = np.sqrt(2) * data * np.conj(decided)
    correlation = np.real(term).sum(axis=1)
    power = (np.abs(data) ** 2).sum(axis=1)
    energy = (np.abs(decided) ** 2).sum(axis=1)
    llr_unit = 31 * n0 * gain[:, 0, None] ** 2 / (8 * np.sqrt(2))
    delta = np.zeros(count)
    for bit in range(bits):
        ones = ((np.arange(len(points)) >> (bits - 1 - bit)) & 1) == 1
        metric = (distance[..., ones].min(axis=-1) - distance[..., ~ones].min(axis=-1)) / (2 * np.sqrt(2))
        wrong = (metric < 0) != (((truth >> (bits - 1 - bit)) & 1) == 1)
        delta += 2 * np.where(wrong, np.minimum(np.abs(metric), llr_unit), 0).sum(axis=1)

    # Correlation refitted over segments, each ring of 16APSK on its own
    fitted = sent[:, kinds == 1] if args.sent else decided
    if args.sent:
        term = np.sqrt(2) * data * np.conj(fitted)
        correlation = np.real(term).sum(axis=1)
        energy = (np.abs(fitted) ** 2).sum(axis=1)
        delta = np.zeros(count)
    rings = (np.abs(fitted) > 1).astype(int) if modulation == 2 else None
    coherent = refit_correlation(term, np.abs(fitted) ** 2, power, args.segment, rings)

    # Known symbols
    known = received[:, kinds != 1] * np.conj(sent[:, kinds != 1]) * np.sqrt(2)
    known_count = known.shape[1]
    known_power = (np.abs(received[:, kinds != 1]) ** 2).sum(axis=1)
    known_coherent = refit_correlation(known, np.ones(known.shape), known_power, args.known_segment)

    aided_table = demap_model.aided_table(modulation)
    blind_table = demap_model.blind_table(modulation, ratio)
    result = {}
    for label, value, known_value in (("old", correlation, np.real(known).sum(axis=1)),
                                      ("refit", coherent, known_coherent)):
        if args.aided == "subtract":
            corrected = value - delta
        elif args.aided == "scale":
            corrected = (correlation - delta) * value / correlation
        else:
            corrected = (correlation - delta) * known_value / np.maximum(np.real(known).sum(axis=1), 1e-9)
        aided = table_db(ratio_db(corrected, power, energy) + 8, aided_table)
        blind = table_db(ratio_db(value, power, energy), blind_table)
        known_db = table_db(ratio_db(known_value, known_power, known_count) + 8, demap_model.aided_table(0))
        combined = esn0_study.combined_db(blind, known_db, args.data, known_count, modulation)
        result[label] = dict(aided=aided, blind=blind, known=known_db, combined=combined)
    return result


def statistics(errors):
    return f"{errors.mean():+.2f} {np.percentile(np.abs(errors), 95):.2f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=400)
    parser.add_argument("--data", type=int, default=1000)
    parser.add_argument("--uw", type=int, default=64)
    parser.add_argument("--pitch", type=int, default=64)
    parser.add_argument("--block", type=int, default=4)
    parser.add_argument("--segment", type=int, default=16, help="data symbols a segment")
    parser.add_argument("--known-segment", type=int, default=4, help="known symbols a segment")
    parser.add_argument("--phase", type=float, default=3.0, help="residual phase, degrees rms")
    parser.add_argument("--jitter", type=float, default=0.0,
                        help="phase error at each pilot block, degrees rms, interpolated between")
    parser.add_argument("--gain", type=float, default=0.02, help="residual gain, rms fraction")
    parser.add_argument("--aided", choices=["subtract", "scale", "known"], default="scale",
                        help="refitted correlation less the correction, or the corrected correlation "
                        "scaled by the gain of the data refit or of the known-symbol refit")
    parser.add_argument("--sent", action="store_true",
                        help="correlate with the sent points, which the design does not know")
    parser.add_argument("--modulations", nargs="+", default=["qpsk", "8psk", "16apsk:2.85"])
    parser.add_argument("--points", nargs="+", type=float, default=[float(p) for p in range(16)])
    args = parser.parse_args()
    print(f"{args.bursts} bursts a point, {args.data} data symbols, segments of {args.segment} data "
          f"and {args.known_segment} known symbols, residual phase {args.phase:g} degrees rms, "
          f"gain {100 * args.gain:g} % rms")
    print("Each estimate: mean error and 95th percentile of |error| in dB, old sums then refit")
    for name in args.modulations:
        rng = np.random.default_rng(23)
        print(name)
        print("  Es/N0   aided old    aided refit  known old    known refit  comb old     comb refit")
        for esn0_db in args.points:
            result = estimates(name, esn0_db, args, rng)
            row = [statistics(result[label][kind] - esn0_db) for kind in ("aided", "known", "combined")
                   for label in ("old", "refit")]
            print(f"  {esn0_db:4.1f}    " + "   ".join(row), flush=True)


if __name__ == "__main__":
    main()
