#!/usr/bin/env python3
"""Timing error of each pilot period through the coarse estimator and datapath models."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "coarse"))
sys.path.insert(0, str(HERE.parent / "detect"))
import coarse_model  # noqa: E402
import symdp_model as model  # noqa: E402

AMPLITUDE = 400.0
HISTORY = 2 * 32 + 12
GARDNER_GAIN = 16

# Formats of the loss and acquisition measurements
POINTS = {
    "qpsk": dict(uw=128, pitch=200, pilots=4, data=1000, esn0=2.6, modulation="qpsk", freq=0.02),
    "apsk": dict(uw=128, pitch=200, pilots=4, data=334, esn0=11.4, modulation="apsk", freq=0.02),
    "acquisition": dict(uw=128, pitch=160, pilots=4, data=160, esn0=-3.0, modulation="qpsk", freq=0.025),
}

# Ways of setting the timing of the first data period: the estimate with the bias table off or
# on, the segment from which the UW's Gardner step applies, the truth, and the truth with a
# uniform error of up to 0.08 sample as the earlier model chains drew it
METHODS = {
    "feedforward": (False, model.TIMING_DELAY_PERIODS),
    "feedforward_uw_step": (False, 1),
    "bias_table": (True, model.TIMING_DELAY_PERIODS),
    "bias_table_uw_step": (True, 1),
    "true": (None, model.TIMING_DELAY_PERIODS),
    "drawn_0.08": ("drawn", model.TIMING_DELAY_PERIODS),
}
DRAWN_ERROR = 0.08


def draw_symbols(rng, uw_bits, kinds, modulation):
    total = len(kinds)
    symbols = np.full(total, (1 + 1j) / math.sqrt(2))
    for n in np.flatnonzero(kinds == 0):
        a, b = model.uw_reference(uw_bits, int(n))
        symbols[n] = (a + 1j * b) / math.sqrt(2)
    points = rng.integers(0, 16, size=total)
    gamma = 2.75
    inner = math.sqrt(16.0 / (4.0 + 12.0 * gamma ** 2))
    for n in np.flatnonzero(kinds == 1):
        p = int(points[n])
        if modulation == "qpsk":
            symbols[n] = np.exp(1j * (math.pi / 4 + (p & 3) * math.pi / 2))
        elif p < 4:
            symbols[n] = inner * np.exp(1j * (math.pi / 4 + p * math.pi / 2))
        else:
            symbols[n] = gamma * inner * np.exp(1j * (math.pi / 12 + (p - 4) * math.pi / 6))
    return symbols


def datapath_offsets(samples_i, samples_q, burst, taps, gardner_gain, first_step_delay):
    """Segment timing offsets of the model's datapath, with the UW's step taken after first_step_delay segments."""
    kinds, segments = model.layout(burst["uw_length"], burst["pilot_pitch"], burst["pilot_length"],
                                   burst["data_symbols"])
    if first_step_delay == model.TIMING_DELAY_PERIODS:
        offsets = []
        out = model.datapath(samples_i, samples_q, burst, taps, gardner_gain, offsets)[2]
        return offsets, out

    # Run segment 0 alone, then restart with its step in place from segment 1
    yi, yq = model.matched_filter(samples_i, samples_q, burst, taps)
    gain = burst["gain"]
    base = (burst["start_sample"] << 16) + (burst["timing_fraction"] << 8)
    offsets = []
    out = np.zeros((len(kinds), 4), dtype=np.int64)
    offset = 0
    steps = {}
    previous = None
    for g, seg in enumerate(segments):
        if g == first_step_delay:
            offset = int(np.clip(offset + steps[0], -model.OFFSET_LIMIT, model.OFFSET_LIMIT - 1))
        elif g >= model.TIMING_DELAY_PERIODS + 1 and (g - model.TIMING_DELAY_PERIODS) in steps:
            offset = int(np.clip(offset + steps[g - model.TIMING_DELAY_PERIODS], -model.OFFSET_LIMIT,
                                 model.OFFSET_LIMIT - 1))
        offsets.append(offset)
        total_error = 0
        for n in range(seg["first"], seg["last"] + 1):
            position = base + (n << 17) + offset
            m = position >> 16
            mu = (position >> 8) & 255
            row = []
            for centre in (m, m - 1):
                vi = model.farrow(yi[centre - 1], yi[centre], yi[centre + 1], yi[centre + 2], mu)
                vq = model.farrow(yq[centre - 1], yq[centre], yq[centre + 1], yq[centre + 2], mu)
                row += [int(model.sat((vi * gain) >> 8, 16)), int(model.sat((vq * gain) >> 8, 16))]
            out[n] = row
            if n > seg["first"]:
                total_error += ((row[0] - previous[0]) * row[2] + (row[1] - previous[1]) * row[3]) >> 12
            previous = row
        steps[g] = int(model.sat(-((total_error * gardner_gain) >> model.GARDNER_SHIFT), 16))
    return offsets, out


def period_errors(out, kinds, segments, symbols, burst, start_true, tau, freq, phase0):
    """Mean squared error of each period's data symbols after the true residual phase and a fitted gain."""
    total = len(kinds)
    position = start_true + tau + 2.0 * np.arange(total)
    estimate = 2 * math.pi * (burst["phase"] / 65536.0 + burst["frequency"] / 2.0 ** 24 *
                              (position - burst["start_sample"]))
    true = phase0 + 2 * math.pi * freq / 2.0 * (position - start_true)
    got = (out[:, 0] + 1j * out[:, 1]) * np.exp(-1j * (true - estimate)) / model.SYMBOL_ONE
    data = kinds == 1
    got = got * np.real(np.vdot(got[data], symbols[data])) / np.real(np.vdot(got[data], got[data]))
    errors = []
    for seg in segments[1:]:
        span = np.arange(seg["first"], seg["last"] + 1)
        span = span[kinds[span] == 1]
        errors.append(float(np.mean(np.abs(got[span] - symbols[span]) ** 2)))
    return errors


def run_point(name, bursts, seed, gardner_gain):
    point = POINTS[name]
    rng = np.random.default_rng(seed)
    drawn_rng = np.random.default_rng([seed, 1])
    taps = model.mf_taps()
    kinds, segments = model.layout(point["uw"], point["pitch"], point["pilots"], point["data"])
    total = len(kinds)
    errors = {method: [] for method in METHODS}
    squares = {method: [] for method in METHODS}
    for number in range(bursts):
        uw_bits = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | \
            (int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
        symbols = draw_symbols(rng, uw_bits, kinds, point["modulation"])

        # Shape and impair the burst
        lag = int(rng.integers(-63, 64))
        tau = float(rng.uniform(0.0, 1.0))
        start_true = HISTORY + lag
        sample_count = HISTORY + 2 * (total - 1) + HISTORY + 1
        freq = float(rng.uniform(-point["freq"], point["freq"]))
        phase0 = float(rng.uniform(-math.pi, math.pi))
        samples_i, samples_q = model.shape_burst(symbols, start_true, tau, sample_count, AMPLITUDE, freq / 2.0,
                                                 phase0, point["esn0"], rng)

        # Estimate on the UW from the detector's lag
        detect_lag = int(np.round(lag + tau))
        estimates = {bias: coarse_model.estimate(samples_i, samples_q, uw_bits, point["uw"], detect_lag, taps,
                                                 bias=bias) for bias in (False, True)}
        drawn = float(drawn_rng.uniform(-DRAWN_ERROR, DRAWN_ERROR))
        for method, (bias, delay) in METHODS.items():
            estimate = estimates[bias is True]
            if bias is None:
                start = start_true + tau
            elif bias == "drawn":
                start = start_true + tau + drawn
            else:
                start = HISTORY + estimate["timing"]
            start_sample = int(math.floor(start))
            fraction = min(255, int(math.floor((start - start_sample) * 256)))
            burst = dict(uw_length=point["uw"], pilot_pitch=point["pitch"], pilot_length=point["pilots"],
                         data_symbols=point["data"], start_sample=start_sample, timing_fraction=fraction,
                         frequency=int(round(estimate["freq"] / 2.0 * 2 ** 24)),
                         phase=int(round(estimate["phase"] / (2 * math.pi) * 65536)) & 0xFFFF,
                         gain=min(0xFFFF, int(round(2 ** 20 / estimate["amplitude"]))))
            offsets, out = datapath_offsets(samples_i, samples_q, burst, taps, 0 if bias is None else gardner_gain,
                                            delay)
            squares[method].append(period_errors(out, kinds, segments, symbols, burst, start_true, tau, freq,
                                                 phase0))
            errors[method].append([start_sample + fraction / 256.0 + o / 65536.0 - start_true - tau
                                   for o in offsets])
        if (number + 1) % 50 == 0:
            print(f"timing_study: {name} {number + 1} of {bursts} bursts", flush=True)
    return errors, squares


def summary(values):
    values = np.asarray(values)
    return np.sqrt(np.mean(values ** 2)), np.percentile(np.abs(values), 99), np.mean(values)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--points", nargs="+", default=list(POINTS), choices=list(POINTS))
    parser.add_argument("--bursts", type=int, default=400)
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--gardner-gain", type=int, default=GARDNER_GAIN)
    arguments = parser.parse_args(argv)
    for k, name in enumerate(arguments.points):
        errors, squares = run_point(name, arguments.bursts, arguments.seed + k, arguments.gardner_gain)
        reference = np.mean(np.array(squares["true"]), axis=0)
        point = POINTS[name]
        for method in METHODS:
            per_segment = np.array(errors[method])
            loss = 10 * np.log10(np.mean(np.array(squares[method]), axis=0) / reference)
            for g in range(1, per_segment.shape[1]):
                rms, p99, mean = summary(per_segment[:, g])
                print(f"timing_study: {name} {point['esn0']:+.1f} dB {method:20s} period {g}: "
                      f"rms {rms:.4f} p99 {p99:.4f} mean {mean:+.4f} samples, loss {loss[g - 1]:.3f} dB",
                      flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
