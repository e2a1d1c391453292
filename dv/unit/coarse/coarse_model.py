#!/usr/bin/env python3
# Coarse estimator reference in floating point

import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "detect"))
import detect_model as dm  # noqa: E402

S0 = dm.S0
SEGMENT = 8
MF_TAPS = 17
FRACTION_STEPS = 256


def timing_bias_table():
    """Timing corrections in 1/256 sample, read from the generated package that the RTL uses."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl", "detect",
                        "pbd_coarse_bias_pkg.sv")
    with open(path) as package:
        entries = re.findall(r"8'd(\d+): return \d+'d(\d+);", package.read())
    table = [0] * len(entries)
    for index, value in entries:
        table[int(index)] = int(value)
    return table


TIMING_BIAS = timing_bias_table()


def correct_timing(d):
    """Quantize the three-point offset to 1/256 sample and remove the pulse's bias."""
    raw = int(np.floor(d * FRACTION_STEPS))
    magnitude = abs(raw)
    if magnitude < len(TIMING_BIAS):
        raw += TIMING_BIAS[magnitude] if raw >= 0 else -TIMING_BIAS[magnitude]
    return raw / FRACTION_STEPS


def mf_taps(beta=0.25, centre=16384):
    """Root-raised cosine taps at 2 samples per symbol, tap 0 is the centre, signed Q1.15."""
    h = dm.rrc(np.arange(MF_TAPS // 2 + 1) / 2.0, beta)
    return np.round(h / h[0] * centre).astype(np.int64)


def matched_filter(x, taps):
    full = np.concatenate([taps[:0:-1], taps])
    return np.convolve(x, full, mode="same")


def estimate(xi, xq, uw_bits, uw_length, lag, taps, approx=True, bias=True):
    """Return timing offset (samples from S0), frequency (cycles per symbol), phase at
    start_sample (radians) and symbol amplitude at the matched filter output."""
    used = (uw_length // SEGMENT) * SEGMENT
    k = used // SEGMENT
    y = matched_filter(xi.astype(float), taps) / 32768 + 1j * matched_filter(xq.astype(float), taps) / 32768
    uw, _ = dm.uw_points(uw_bits, used)
    base = S0 + lag + 2 * np.arange(used)
    cz = np.conj(uw) * np.sqrt(2) / (1 - 1j)
    z = {m: (y[base + m] * cz).reshape(k, SEGMENT).sum(axis=1) for m in (-1, 0, 1)}

    def mag(v):
        if not approx:
            return np.abs(v)
        a, b = np.abs(v.real), np.abs(v.imag)
        return np.maximum(a, b) + 0.375 * np.minimum(a, b)

    amp = {m: np.sum(mag(z[m])) for m in (-1, 0, 1)}
    den = 2 * (2 * amp[0] - amp[1] - amp[-1])
    d = (amp[1] - amp[-1]) / den if den > 0 else 0.0
    d = float(np.clip(d * TIMING_GAIN, -1, 1))
    if bias:
        d = correct_timing(d)
    zi = d * (d - 1) / 2 * z[-1] + (1 - d * d) * z[0] + d * (d + 1) / 2 * z[1]

    r1 = np.sum(zi[1:] * np.conj(zi[:-1]))
    theta1 = np.angle(r1)
    span = k // 2
    rl = np.sum(zi[span:] * np.conj(zi[:-span]))
    resid = np.angle(rl * np.exp(-1j * span * theta1))
    theta = span * theta1 + resid
    freq = theta / (2 * np.pi * SEGMENT * span)

    p = np.sum(zi * np.exp(-1j * 2 * np.pi * freq * SEGMENT * np.arange(k)))
    # The quarter-turn correlation leaves the carrier phase plus pi/4
    centre_phase = np.angle(p) - np.pi / 4
    start = S0 + lag + d
    start_sample = int(np.floor(start))
    fraction = start - start_sample
    phase = centre_phase - 2 * np.pi * (freq / 2) * (fraction + SEGMENT - 1)
    amplitude = np.abs(p) / used
    return {"timing": lag + d, "freq": freq, "phase": phase, "amplitude": amplitude,
            "start_sample": start_sample, "fraction": fraction}


TIMING_GAIN = 1.0


def crb_freq(esn0_db, n):
    rho = 10 ** (esn0_db / 10)
    return np.sqrt(6 / ((2 * np.pi) ** 2 * rho * n * (n * n - 1)))


def study(trials=400):
    rng = np.random.default_rng(4)
    taps = mf_taps()
    uw_bits = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | (
        int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
    for uw_length, esn0 in [(128, -3.0), (128, 3.0), (32, 3.0), (32, 10.0), (128, 20.0)]:
        ft, ff, fp, fa = [], [], [], []
        for _ in range(trials):
            start = rng.uniform(-60, 60)
            lag = int(np.round(start))
            xi, xq, info = dm.make_slot(rng, uw_bits, uw_length, esn0, True, start=start,
                                        freq=rng.uniform(-0.025, 0.025), scale=400.0)
            est = estimate(xi, xq, uw_bits, uw_length, lag, taps)
            ft.append(est["timing"] - start)
            ff.append(est["freq"] - info["freq"])
            ph = info["phase"] - 2 * np.pi * info["freq"] / 2 * (S0 + start - est["start_sample"])
            fp.append(np.angle(np.exp(1j * (est["phase"] - ph))))
            fa.append(est["amplitude"])
        ft, ff, fp = np.array(ft), np.array(ff), np.array(fp)
        print(f"UW {uw_length} at {esn0:5.1f} dB: timing bias {ft.mean():+.3f} std {ft.std():.3f} samples, "
              f"freq bias {ff.mean():+.2e} std {ff.std():.2e} cycles/symbol (CRB {crb_freq(esn0, uw_length):.2e}), "
              f"phase std {np.degrees(fp.std()):.1f} deg, amplitude mean {np.mean(fa):.1f}", flush=True)


if __name__ == "__main__":
    study()
