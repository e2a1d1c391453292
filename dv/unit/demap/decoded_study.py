#!/usr/bin/env python3
"""Es/N0 of tracked bursts refitted over their known symbols, in the top-level sweep format."""

import argparse
import concurrent.futures
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import apsk_study  # noqa: E402
import demap_model  # noqa: E402
import esn0_study  # noqa: E402
from apsk_study import symdp_model  # noqa: E402
from pbd_model import esn0, modem  # noqa: E402

RATIO = 11674
DD_GAIN = 32
MODULATIONS = {"qpsk": (0, "QPSK", 2), "8psk": (1, "8PSK", 3), "16apsk": (2, "16APSK", 4)}
LENGTHS = (16, 32, 64, 128, 0)


def known_fit(received, sent, length, rings):
    """Es/N0 from a complex gain fitted to every segment of length symbols (0: the whole burst)
    and, with rings, to each ring within it. The noise that the fits take is put back in closed
    form, so the noise estimate is unbiased."""
    count = len(received)
    length = length or count
    starts = np.arange(0, count, length)
    term = received * np.conj(sent)
    energy = np.abs(sent) ** 2
    groups = (np.abs(sent) > 1).astype(int) if rings else np.zeros(count, int)
    fitted = 0.0
    fits = 0
    for group in np.unique(groups):
        mask = groups == group
        correlation = np.add.reduceat(np.where(mask, term, 0), starts)
        weight = np.add.reduceat(np.where(mask, energy, 0), starts)
        used = weight > 0
        fitted += float((np.abs(correlation[used]) ** 2 / weight[used]).sum())
        fits += int(used.sum())
    power = float((np.abs(received) ** 2).sum())
    noise = (power - fitted) / (count - fits)
    signal = max(fitted - fits * noise, 1e-12)
    return 10 * math.log10(signal / (count * noise))


def segment_ratio(received, points, segment, correction, groups):
    """Es/N0 from one complex gain a segment and group, given the correlation against the points
    and the real part that each segment's wrong decisions take back."""
    term = received * np.conj(points)
    energy = np.abs(points) ** 2
    fitted = 0.0
    fits = 0
    for group in np.unique(groups):
        mask = groups == group
        count = segment.max() + 1
        correlation = np.bincount(segment[mask], term[mask].real, count) + 1j * np.bincount(
            segment[mask], term[mask].imag, count)
        correlation -= np.bincount(segment[mask], correction[mask], count)
        weight = np.bincount(segment[mask], energy[mask], count)
        used = weight > 0
        fitted += float((np.abs(correlation[used]) ** 2 / weight[used]).sum())
        fits += int(used.sum())
    power = float((np.abs(received) ** 2).sum())
    noise = (power - fitted) / (len(received) - fits)
    signal = max(fitted - fits * noise, 1e-12)
    return 10 * math.log10(signal / (len(received) * noise))


def decoded_fit(tracked, kinds, bits, symbols, modulation, labels):
    """Report of a walked burst from the unit model of the walk, the stored data symbols against
    the points of their sent bits, and the same fit in floating point with exact unit points
    (None where the burst has no more data symbols than fits, which then reports its
    decoder-aided value)."""
    data = tracked[kinds == 1]
    if len(data) == 0:
        return None
    count = min(len(data), demap_model.STORE_LIMIT)
    stored = [(demap_model.stored_value(int(i)), demap_model.stored_value(int(q))) for i, q in data[:count]]
    table = demap_model.point_table(modulation, tuple(labels) if modulation == 2 else None)
    bits_per_symbol = modulation + 2
    weights = 1 << np.arange(bits_per_symbol - 1, -1, -1)
    values = bits[:count * bits_per_symbol].reshape(count, bits_per_symbol) @ weights
    entries = [table[int(v)] for v in values]
    power, fitted, symbol_count, fits = demap_model.fit_sums(stored, entries)
    if symbol_count <= fits:
        return None
    walked = demap_model.fit_ratio(power, fitted, symbol_count, fits) / 256

    # Repeat the fit in floating point on the same stored symbols
    received = np.array([complex(i, q) for i, q in stored])
    sent = symbols[:count]
    groups = (np.abs(sent) > 1).astype(int) if modulation == 2 else np.zeros(count, int)
    index = 2 * (np.arange(count) // demap_model.FIT_SEGMENT) + groups
    term = received * np.conj(sent / np.abs(sent))
    total = int(index.max()) + 1
    correlation = np.bincount(index, term.real, total) + 1j * np.bincount(index, term.imag, total)
    number = np.bincount(index, minlength=total)
    used = number > 0
    fitted = float((np.abs(correlation[used]) ** 2 / number[used]).sum())
    fits = int(used.sum())
    power = float((np.abs(received) ** 2).sum())
    signal = max(count * fitted - fits * power, 1e-12)
    return walked, 10 * math.log10(signal / (count * (power - fitted)))


def check_point_tables():
    """Stop unless the walk's point table gives the angle and ring of every point that the
    transmitter model sends."""
    labels = modem.default_apsk_labels()
    for label, (modulation, name, _) in MODULATIONS.items():
        points = modem.constellation(name, RATIO, labels)[0]
        table = demap_model.point_table(modulation, tuple(labels) if modulation == 2 else None)
        for point, (c, s, group) in zip(points, table):
            turned = abs(np.angle(complex(c, s) * np.conj(point)))
            ring = int(abs(point) > 1) if modulation == 2 else 0
            if turned > 1e-3 or group != ring:
                sys.exit(f"decoded_study: the point table of {label} does not match the transmitter")
    print("decoded_study: the walk's point tables match the transmitter for every modulation", flush=True)


def one_burst(modulation, name, bits_per_symbol, esn0_db, seed, data_symbols, known_lengths):
    """Reports of one burst, as built and refitted over the known symbols."""
    rng = np.random.default_rng(seed)
    labels = modem.default_apsk_labels()
    bits = rng.integers(0, 2, data_symbols * bits_per_symbol)
    symbols = modem.map_bits(bits, name, RATIO, labels)
    uw_bits = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | \
        (int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)

    # Send the burst through the datapath and tracking models
    impaired = apsk_study.impaired_burst(rng, uw_bits, symbols, esn0_db)
    burst, kinds, segments, dp = apsk_study.datapath_symbols(impaired, symdp_model.mf_taps(), modulation, "coarse")
    tracked = apsk_study.tracked_symbols(impaired, burst, kinds, segments, dp, uw_bits, "smoother-exact",
                                         DD_GAIN)

    # Run the demapper model and the disagreement of a converged codeword
    uw = [(uw_bits >> (2 * n)) & 3 for n in range(apsk_study.UW_LENGTH)]
    demapper = demap_model.Burst(modulation, RATIO, labels, uw)
    disagreement = 0
    data_index = 0
    wrong = np.zeros(len(kinds))
    for n, (kind, (i, q)) in enumerate(zip(kinds, tracked)):
        llrs = demapper.symbol(int(kind), int(i), int(q))
        if llrs is not None:
            for lane in range(bits_per_symbol):
                if (llrs[lane] < 0) != bool(bits[data_index * bits_per_symbol + lane]):
                    disagreement += abs(llrs[lane])
                    wrong[n] += abs(llrs[lane])
            data_index += 1
    result = dict(aided=demapper.aided_esn0(disagreement) / 256,
                  unbounded=demapper.aided_esn0(disagreement, margin=None) / 256,
                  combined=demapper.esn0() / 256,
                  blind=demapper.blind_esn0() / 256)

    # Walk the stored data symbols, or keep the decoder-aided report of a burst too short for it
    walked = decoded_fit(tracked, kinds, bits, symbols, modulation, labels)
    result["fit"], result["fitfloat"] = (result["aided"], result["aided"]) if walked is None else walked

    # Refit over every symbol, all of them known once the codeword converged
    sent = np.full(len(kinds), (1 + 1j) / math.sqrt(2))
    for n in range(apsk_study.UW_LENGTH):
        a, b = symdp_model.uw_reference(uw_bits, n)
        sent[n] = (a + 1j * b) / math.sqrt(2)
    sent[kinds == 1] = symbols
    received = (tracked[:, 0] + 1j * tracked[:, 1]) / demap_model.SYMBOL_ONE
    for length in LENGTHS:
        result[f"refit{length}"] = known_fit(received, sent, length, modulation == 2)

    # Refit over segments of data symbols against the decisions, each segment's real part
    # corrected by its own disagreement, the imaginary part left as decided
    scale, shift = demapper.scale
    correction = 2 * wrong * 2.0 ** shift / scale / demap_model.SYMBOL_ONE / math.sqrt(2)
    points = modem.constellation(name, RATIO, labels)[0]
    decided = points[np.argmin(np.abs(received[:, None] - points[None, :]), axis=1)]
    reference = np.where(kinds == 1, decided, sent)
    data_before = np.concatenate([[0], np.cumsum(kinds == 1)[:-1]])
    for length in (16, 32, 64):
        segment = data_before // length
        result[f"llr{length}"] = segment_ratio(received, reference, segment, correction,
                                               np.zeros(len(kinds), int))
        if modulation == 2:
            rings = (np.abs(reference) > 1).astype(int)
            result[f"llrring{length}"] = segment_ratio(received, reference, segment, correction, rings)
        result[f"sentseg{length}"] = segment_ratio(received, sent, segment, np.zeros(len(kinds)),
                                                   (np.abs(sent) > 1).astype(int) if modulation == 2
                                                   else np.zeros(len(kinds), int))

    # Refit the known-symbol part of the combined estimate over the UW and pilots alone
    known = kinds != 1
    for length in known_lengths:
        known_db = known_fit(received[known], sent[known], length, False)
        known_q88 = int(round(known_db * 256))
        result[f"combined{length}"] = demap_model.combine(
            demapper.blind_esn0(), known_q88, demapper.data_count, demapper.known_count, modulation) / 256
    return result


def run_point(arguments):
    label, esn0_db, bursts, seed, data_symbols, known_lengths, layout = arguments
    apsk_study.UW_LENGTH, apsk_study.PILOT_PITCH, apsk_study.PILOT_LENGTH = layout
    modulation, name, bits_per_symbol = MODULATIONS[label]
    rows = [one_burst(modulation, name, bits_per_symbol, esn0_db, [seed, modulation, int(esn0_db * 10), k],
                      data_symbols, known_lengths) for k in range(bursts)]
    points = modem.constellation(name, RATIO, modem.default_apsk_labels())[0]
    bound_rng = np.random.default_rng([seed, modulation, int(esn0_db * 10)])
    known = apsk_study.UW_LENGTH + apsk_study.PILOT_LENGTH * -(-data_symbols // apsk_study.PILOT_PITCH)
    bounds = (1.96 * esn0_study.crb_db(points, esn0_db, 0, data_symbols + known, bound_rng),
              1.96 * esn0_study.crb_db(points, esn0_db, data_symbols, known, bound_rng),
              1.96 * esn0_study.crb_db(points, esn0_db, 0, min(data_symbols, demap_model.STORE_LIMIT),
                                      bound_rng))
    tolerance = esn0.sanity_tolerance_db(data_symbols, esn0_db, name, RATIO)
    results = {key: np.array([row[key] for row in rows]) for key in rows[0]}
    return label, esn0_db, results, bounds, tolerance


def statistics(values, truth):
    error = values - truth
    return f"{error.mean():+.2f} {np.percentile(np.abs(error), 95):.2f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=100)
    parser.add_argument("--data", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--uw", type=int, default=apsk_study.UW_LENGTH, help="UW symbols")
    parser.add_argument("--pitch", type=int, default=apsk_study.PILOT_PITCH, help="data symbols a period")
    parser.add_argument("--block", type=int, default=apsk_study.PILOT_LENGTH, help="pilots a block")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--modulations", nargs="+", default=list(MODULATIONS))
    parser.add_argument("--points", nargs="+", type=float, default=[float(p) for p in range(16)])
    parser.add_argument("--known-lengths", nargs="+", type=int, default=[0, 4, 24],
                        help="segments of the UW and pilot refit of the combined estimate")
    args = parser.parse_args()
    apsk_study.UW_LENGTH = args.uw
    apsk_study.PILOT_PITCH = args.pitch
    apsk_study.PILOT_LENGTH = args.block
    print(f"decoded_study: {args.bursts} bursts a point, {args.data} data symbols, UW "
          f"{apsk_study.UW_LENGTH}, {apsk_study.PILOT_LENGTH} pilots every {apsk_study.PILOT_PITCH}, "
          f"Gardner {apsk_study.GARDNER_GAIN}, 16APSK loop {DD_GAIN}", flush=True)
    check_point_tables()
    print("decoded_study: each column is the mean error and the 95th percentile of |error| in dB; aided: "
          "the decoder-aided report, unbounded: the same without the fall-back to the combined estimate; "
          "fit: the report of a walked burst, from the model of the walk, fitfloat: the same fit in "
          "floating point; "
          "refitN: gains fitted to the sent points over segments of N symbols in arrival order (0: whole "
          "burst); sentsegN: the same over segments of N data symbols, known symbols joining the open "
          "segment; llrN: those segments against the decided points, the real part corrected by the "
          "segment's disagreement; combinedN: combined estimate with its known part refitted over N "
          "known symbols; bound: 1.96 times the Cramer-Rao bound with every symbol known (decoded), "
          "with only the UW and pilots known (not decoded) and over the stored data symbols alone, all "
          "known (stored)", flush=True)
    layout = (args.uw, args.pitch, args.block)
    work = [(label, esn0_db, args.bursts, args.seed, args.data, args.known_lengths, layout)
            for label in args.modulations for esn0_db in args.points]
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for label, esn0_db, result, bounds, tolerance in pool.map(run_point, work):
            row = "  ".join(f"{key} {statistics(values, esn0_db)}" for key, values in result.items())
            print(f"decoded_study: {label:6s} {esn0_db:4.1f} dB  {row}  bound decoded {bounds[0]:.2f} "
                  f"not decoded {bounds[1]:.2f} stored {bounds[2]:.2f}", flush=True)
            outside = "  ".join(f"{key} {int(np.sum(np.abs(values - esn0_db) > tolerance))}"
                                for key, values in result.items())
            print(f"decoded_study: {label:6s} {esn0_db:4.1f} dB  bursts more than {tolerance:.2f} dB "
                  f"off: {outside}", flush=True)


if __name__ == "__main__":
    main()
