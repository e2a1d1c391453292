#!/usr/bin/env python3
# Detector form study: miss and false-detection rates at the QPSK rate-1/5 point

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import detect_model as dm  # noqa: E402

LAGS = np.arange(-dm.LAG_MAX, dm.LAG_MAX + 1)


def magnitude(z):
    a = np.maximum(np.abs(z.real), np.abs(z.imag))
    b = np.minimum(np.abs(z.real), np.abs(z.imag))
    return a + 0.375 * b


def metric_plain(x, uw):
    n = np.arange(len(uw))
    idx = dm.S0 + LAGS[:, None] + 2 * n[None, :]
    y = x[idx] * np.conj(uw)[None, :]
    return magnitude(np.sum(y[:, 1:] * np.conj(y[:, :-1]), axis=1))


def metric_segments(x, uw, seg):
    f = np.zeros_like(x)
    f[1:-1] = x[:-2] + 2 * x[1:-1] + x[2:]
    k = len(uw) // seg
    n = np.arange(k * seg)
    idx = dm.S0 + LAGS[:, None] + 2 * n[None, :]
    y = (f[idx] * np.conj(uw[:k * seg])[None, :]).reshape(len(LAGS), k, seg).sum(axis=2)
    return magnitude(np.sum(y[:, 1:] * np.conj(y[:, :-1]), axis=1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=3000)
    parser.add_argument("--uw", type=int, default=128)
    parser.add_argument("--esn0", type=float, default=-3.0)
    parser.add_argument("--freq", type=float, default=0.025)
    args = parser.parse_args()
    rng = np.random.default_rng(7)
    bits = 0
    for n in range(args.uw):
        bits |= int(rng.integers(0, 4)) << (2 * n)
    uw, _ = dm.uw_points(bits, args.uw)
    fixed = dm.Detector(0x680, 2)

    forms = {
        "plain symbol-spaced differential": lambda x, xi, xq: metric_plain(x, uw),
        "filtered, 4-symbol segments": lambda x, xi, xq: metric_segments(x, uw, 4),
        "filtered, 8-symbol segments": lambda x, xi, xq: metric_segments(x, uw, 8),
        "filtered, 16-symbol segments": lambda x, xi, xq: metric_segments(x, uw, 16),
        "8-symbol segments, fixed point": lambda x, xi, xq: fixed.lag_metrics(xi, xq, bits, args.uw).astype(float),
    }
    peaks = {name: {"empty": [], "burst": []} for name in forms}
    means = {name: [] for name in forms}
    own = {"empty": [], "burst": []}
    for trial in range(args.trials):
        for present in (False, True):
            xi, xq, info = dm.make_slot(rng, bits, args.uw, args.esn0, present,
                                        freq=rng.uniform(-args.freq, args.freq) if present else None)
            x = xi + 1j * xq
            for name, form in forms.items():
                m = form(x, xi, xq)
                index = int(np.argmax(m))
                if present:
                    near = abs(LAGS[index] - info["start"]) <= 1.0
                    peaks[name]["burst"].append(m[index] if near else 0.0)
                else:
                    peaks[name]["empty"].append(m[index])
                    means[name].append(m.mean())
                if name.endswith("fixed point"):
                    ratio = m[index] / max(m.mean(), 1.0)
                    if present:
                        own["burst"].append(ratio if near else 0.0)
                    else:
                        own["empty"].append(ratio)
        if trial % 500 == 0:
            print(f"trial {trial}", file=sys.stderr, flush=True)

    print(f"UW {args.uw} symbols, Es/N0 {args.esn0} dB, frequency within +-{args.freq} of symbol rate, "
          f"{args.trials} bursts and {args.trials} empty slots")
    thresholds = [4.0, 4.5, 5.0, 5.5, 6.0, 6.5, 7.0, 7.5]
    print("form | " + " | ".join(f"T={t}: miss, false" for t in thresholds))
    for name in forms:
        noise = np.mean(means[name])
        empty = np.array(peaks[name]["empty"]) / noise
        burst = np.array(peaks[name]["burst"]) / noise
        cells = [f"{np.mean(burst <= t):.4f}, {np.mean(empty > t):.4f}" for t in thresholds]
        print(f"{name} | " + " | ".join(cells))

    # Test each window against its own mean, as a carrier does before its first empty slot
    empty = np.array(own["empty"])
    burst = np.array(own["burst"])
    cells = [f"{np.mean(burst <= t):.4f}, {np.mean(empty > t):.4f}" for t in thresholds]
    print("8-symbol segments, fixed point, own window mean | " + " | ".join(cells))


if __name__ == "__main__":
    main()
