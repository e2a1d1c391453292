#!/usr/bin/env python3
"""Error vector magnitude floor of the symbol datapath and tracking models, one mechanism at a time."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import symdp_model as model  # noqa: E402

UW_LENGTH = 128
PILOT_PITCH = 200
PILOT_LENGTH = 4
DATA_SYMBOLS = 334
AMPLITUDE = 400.0
HISTORY = 2 * 32 + 12
GAMMA = 2.75
DD_GAIN = 32

# Mechanisms replaced by their true or exact version
SWITCHES = {
    "model": (),
    "timing": ("timing",),
    "interp": ("interp",),
    "phase": ("phase",),
    "gain": ("gain",),
    "timing+interp": ("timing", "interp"),
    "timing+phase": ("timing", "phase"),
    "timing+interp+phase+gain": ("timing", "interp", "phase", "gain"),
}


def exact_interpolate(y, centre, mu):
    """Band-limited interpolation of the matched filter output with a long windowed sinc."""
    k = np.arange(-24, 25)
    t = k - mu / 256.0
    h = np.sinc(t) * np.kaiser(len(k), 8.0)
    return int(round(float(np.dot(h, y[centre + k]))))


def datapath(samples_i, samples_q, burst, taps, gardner_gain, interp_exact):
    """Copy of the model's datapath with an optional exact interpolator."""
    kinds, segments = model.layout(burst["uw_length"], burst["pilot_pitch"], burst["pilot_length"],
                                   burst["data_symbols"])
    yi, yq = model.matched_filter(samples_i, samples_q, burst, taps)
    gain = burst["gain"]
    base = (burst["start_sample"] << 16) + (burst["timing_fraction"] << 8)
    out = np.zeros((len(kinds), 4), dtype=np.int64)
    steps = {}
    offset = 0
    for g, seg in enumerate(segments):
        if g >= model.TIMING_DELAY_PERIODS:
            offset = int(np.clip(offset + steps[g], -model.OFFSET_LIMIT, model.OFFSET_LIMIT - 1))
        for n in range(seg["first"], seg["last"] + 1):
            position = base + (n << 17) + offset
            m = position >> 16
            mu = (position >> 8) & 255
            for col, centre in ((0, m), (2, m - 1)):
                if interp_exact:
                    vi = exact_interpolate(yi, centre, mu)
                    vq = exact_interpolate(yq, centre, mu)
                else:
                    vi = model.farrow(yi[centre - 1], yi[centre], yi[centre + 1], yi[centre + 2], mu)
                    vq = model.farrow(yq[centre - 1], yq[centre], yq[centre + 1], yq[centre + 2], mu)
                out[n, col] = model.sat((vi * gain) >> 8, 16)
                out[n, col + 1] = model.sat((vq * gain) >> 8, 16)
        total_error = 0
        for n in range(seg["first"] + 1, seg["last"] + 1):
            e = ((out[n, 0] - out[n - 1, 0]) * out[n, 2] + (out[n, 1] - out[n - 1, 1]) * out[n, 3]) >> 12
            total_error += int(e)
        steps[g + model.TIMING_DELAY_PERIODS] = int(model.sat(-((total_error * gardner_gain) >> model.GARDNER_SHIFT), 16))
    return kinds, segments, out


def run(modulation, esn0_db, freq, tau, coarse_error, seed, switches, gardner_gain):
    rng = np.random.default_rng(seed)
    uw_bits = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | \
        (int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
    kinds, segments = model.layout(UW_LENGTH, PILOT_PITCH, PILOT_LENGTH, DATA_SYMBOLS)
    total = len(kinds)

    # Draw the symbols
    symbols = np.full(total, (1 + 1j) / math.sqrt(2))
    for n in range(UW_LENGTH):
        a, b = model.uw_reference(uw_bits, n)
        symbols[n] = (a + 1j * b) / math.sqrt(2)
    points = rng.integers(0, 16, size=total)
    inner = math.sqrt(16.0 / (4.0 + 12.0 * GAMMA ** 2))
    for n in np.flatnonzero(kinds == 1):
        p = int(points[n])
        if modulation == "qpsk":
            symbols[n] = np.exp(1j * (math.pi / 4 + (p & 3) * math.pi / 2))
        elif p < 4:
            symbols[n] = inner * np.exp(1j * (math.pi / 4 + p * math.pi / 2))
        else:
            symbols[n] = GAMMA * inner * np.exp(1j * (math.pi / 12 + (p - 4) * math.pi / 6))

    # Shape and impair the burst
    start_sample = HISTORY + int(rng.integers(-64, 65))
    sample_count = HISTORY + 2 * (total - 1) + HISTORY + 1
    freq_sample = freq / 2.0
    phase0 = float(rng.uniform(-math.pi, math.pi))
    samples_i, samples_q = model.shape_burst(symbols, start_sample, tau, sample_count, AMPLITUDE, freq_sample,
                                             phase0, esn0_db, rng)

    # Take the coarse estimates
    taps = model.mf_taps()
    if "timing" in switches:
        timing_fraction = int(np.clip(round(tau * 256), 0, 255))
        gardner_gain = 0
    else:
        timing_fraction = int(np.clip(math.floor((tau + coarse_error) * 256), 0, 255))
    frequency = int(round((freq_sample + rng.uniform(-1e-4, 1e-4)) * 2 ** 24))
    phase = int(round((phase0 + rng.uniform(-0.3, 0.3)) * 65536 / (2 * math.pi))) & 0xFFFF
    response = AMPLITUDE * sum(taps[abs(k)] / 32768.0 * float(model.rrc(np.array([k / 2.0]), 0.25)[0])
                               for k in range(-8, 9))
    gain = int(round(4096 * 256 / response))
    burst = dict(uw_length=UW_LENGTH, pilot_pitch=PILOT_PITCH, pilot_length=PILOT_LENGTH,
                 data_symbols=DATA_SYMBOLS, start_sample=start_sample, timing_fraction=timing_fraction,
                 frequency=frequency, phase=phase, gain=gain, modulation=2 if modulation == "apsk" else 0)
    kinds, segments, dp = datapath(samples_i, samples_q, burst, taps, gardner_gain, "interp" in switches)

    # Remove the phase by tracking or by the true residual line
    if "phase" in switches:
        position = start_sample + tau + 2.0 * np.arange(total)
        estimate = 2 * math.pi * (phase / 65536.0 + frequency / 2.0 ** 24 * (position - start_sample))
        true = phase0 + 2 * math.pi * freq_sample * (position - start_sample)
        got = (dp[:, 0] + 1j * dp[:, 1]) * np.exp(-1j * (true - estimate))
    else:
        tr = model.tracking(dp, kinds, segments, burst, uw_bits)
        if modulation == "apsk":
            tr = model.decision_directed(tr, kinds, segments, DD_GAIN)
        got = tr[:, 0] + 1j * tr[:, 1]
    data = kinds == 1
    got = got[data] / model.SYMBOL_ONE
    ideal = symbols[data]
    if "gain" in switches:
        got = got * np.real(np.vdot(got, ideal)) / np.real(np.vdot(got, got))
    evm = 10 * math.log10(np.mean(np.abs(got - ideal) ** 2) / np.mean(np.abs(ideal) ** 2))
    outer = np.abs(ideal) > 1.0
    radius = np.mean(np.abs(got[outer])) / np.mean(np.abs(ideal[outer])) - 1.0
    return evm, radius


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--esn0", type=float, nargs="+", default=[40.0, 100.0])
    parser.add_argument("--freq", type=float, nargs="+", default=[-0.02, 0.0, 0.02])
    parser.add_argument("--tau", type=float, nargs="+", default=[0.0, 0.25, 0.5, 0.75])
    parser.add_argument("--coarse-error", type=float, nargs="+", default=[0.0, 0.08])
    parser.add_argument("--modulation", nargs="+", default=["apsk", "qpsk"], choices=["apsk", "qpsk"])
    parser.add_argument("--switches", nargs="+", default=list(SWITCHES))
    parser.add_argument("--gardner-gain", type=int, default=16)
    parser.add_argument("--seed", type=int, default=900)
    arguments = parser.parse_args(argv)
    for modulation in arguments.modulation:
        for esn0_db in arguments.esn0:
            for coarse_error in arguments.coarse_error:
                for name in arguments.switches:
                    evms, radii = [], []
                    for freq in arguments.freq:
                        for k, tau in enumerate(arguments.tau):
                            evm, radius = run(modulation, esn0_db, freq, tau, coarse_error,
                                                 arguments.seed + k, SWITCHES[name], arguments.gardner_gain)
                            evms.append(evm)
                            radii.append(radius)
                    print("floor_study: {} {:.0f} dB coarse {:+.2f} {:26s} EVM {:6.1f} .. {:6.1f} dB, "
                          "outer radius {:+.2%} .. {:+.2%}  [{}]".format(
                              modulation, esn0_db, coarse_error, name, min(evms), max(evms), min(radii),
                              max(radii), " ".join("{:.1f}".format(e) for e in evms)), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
