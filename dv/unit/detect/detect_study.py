#!/usr/bin/env python3
# Detector form study: miss and false-detection rates at the QPSK rate-1/5 point

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import detect_model as dm  # noqa: E402

LAGS = np.arange(-dm.LAG_MAX, dm.LAG_MAX + 1)
SEGMENT = 8


def magnitude(z):
    a = np.maximum(np.abs(z.real), np.abs(z.imag))
    b = np.minimum(np.abs(z.real), np.abs(z.imag))
    return a + 0.375 * b


def lag_sums(x, uw):
    """Differential sum and segment energies of every lag, 8-symbol segments."""
    f = np.zeros_like(x)
    f[1:-1] = x[:-2] + 2 * x[1:-1] + x[2:]
    k = len(uw) // SEGMENT
    n = np.arange(k * SEGMENT)
    v = f[dm.S0 + LAGS[:, None] + 2 * n[None, :]]
    s = (v * np.conj(uw[:k * SEGMENT])[None, :]).reshape(len(LAGS), k, SEGMENT).sum(axis=2)
    e = (np.abs(v) ** 2).reshape(len(LAGS), k, SEGMENT).sum(axis=2)
    return np.sum(s[:, 1:] * np.conj(s[:, :-1]), axis=1), e


def forms(x, uw):
    """Peak-selection metric and decision statistic of each candidate form."""
    d, e = lag_sums(x, uw)
    m = magnitude(d)
    span = e.sum(axis=1)
    pairs = (e[:, 1:] * e[:, :-1]).sum(axis=1)
    return {
        "|D| against a noise estimate": (m, m),
        "|D| against the window mean": (m, m / np.mean(m)),
        "|D|^2 against span energy squared": (m / span, np.abs(d) ** 2 / span ** 2),
        "|D|^2 against segment pair energies": (m ** 2 / pairs, np.abs(d) ** 2 / pairs / 64),
    }


def scenario(name, rng, bits, uw_length):
    """Slot options of one scenario."""
    frequency = float(rng.uniform(-0.025, 0.025))
    if name == "empty":
        return -3.0, False, {}
    if name == "burst":
        return -3.0, True, {"freq": frequency}
    if name.startswith("tail"):
        return -3.0, False, {"tail": (int(rng.integers(-4, 33)), float(name[4:]))}
    start = float(rng.uniform(-64, 64))
    gap = int(rng.integers(2, 13))
    after = int(rng.integers(2, 13))
    return -3.0, True, {"freq": frequency, "start": start, "length": 132, "tail": (gap - start / 2, 7.0),
                        "head": (dm.S0 + start + 2 * (132 + after), 7.0)}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--uw", type=int, default=128)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    bits = 0
    for n in range(args.uw):
        bits |= int(rng.integers(0, 4)) << (2 * n)
    uw, _ = dm.uw_points(bits, args.uw)
    names = ["empty", "burst", "tail7", "tail20", "neighbours"]
    peaks = {}
    means = []
    model_means = []
    built = {"first window": {}, "with an estimate": {}}
    settled = None
    for name in names:
        for trial in range(args.trials):
            esn0, present, options = scenario(name, rng, bits, args.uw)
            xi, xq, info = dm.make_slot(rng, bits, args.uw, esn0, present, **options)
            x = (xi + 1j * xq).astype(complex)
            found = {}
            for form, (select, statistic) in forms(x, uw).items():
                index = int(np.argmax(select))
                found[form] = (LAGS[index], statistic[index])
            # As built: a carrier's first window, and a carrier whose estimate has settled
            first = dm.Detector(0x0680, 2).run(xi, xq, bits, args.uw, 0)
            found["as built (bit-true model)"] = (first["lag"], first["ratio"])
            if name == "empty":
                means.append(np.mean(forms(x, uw)["|D| against a noise estimate"][0]))
                model_means.append(first["noise"])
                built["first window"].setdefault(name, []).append(first["accept"])
            else:
                known = dm.Detector(0x0680, 2)
                known.noise[0] = settled
                result = known.run(xi, xq, bits, args.uw, 0)
                for label, outcome in (("first window", first), ("with an estimate", result)):
                    near = "start" not in info or abs(outcome["lag"] - info["start"]) <= 1.0
                    built[label].setdefault(name, []).append(outcome["accept"] and near)
            for form, (lag, value) in found.items():
                near = "start" not in info or abs(lag - info["start"]) <= 1.0
                peaks.setdefault(form, {}).setdefault(name, []).append(value if near else -1.0)
        if name == "empty":
            settled = int(np.mean(model_means))
        print(f"{name}: {args.trials} slots", file=sys.stderr, flush=True)

    # The running estimate settles to the mean metric of empty slots
    noise = np.mean(means)
    for name in names:
        peaks["|D| against a noise estimate"][name] = [
            v / noise if v >= 0 else v for v in peaks["|D| against a noise estimate"][name]]

    print(f"UW {args.uw} symbols, Es/N0 -3 dB, frequency within 2.5% of the symbol rate, timing over the "
          f"window, {args.trials} slots per scenario")
    print("scenarios: empty slot; burst; empty slot with a tail at 7 dB or 20 dB (10 or 23 dB above the "
          "operating point); burst between a tail and a head at 7 dB")
    for form, table in peaks.items():
        empty = np.array(table["empty"])
        burst = np.array(table["burst"])
        low = np.quantile(empty, 0.99)
        high = np.quantile(burst[burst >= 0], 0.05) if np.any(burst >= 0) else low
        print(f"\n{form}: empty peak 99.9% {np.quantile(empty, 0.999):.4g}, max {empty.max():.4g}; "
              f"burst 0.1% {np.quantile(burst, 0.001):.4g}, median {np.median(burst):.4g}")
        for threshold in np.linspace(low, high, 7):
            cells = []
            for name in names:
                values = np.array(table[name])
                if name in ("burst", "neighbours"):
                    cells.append(f"{name} miss {np.mean(values <= threshold):.4f}")
                else:
                    cells.append(f"{name} false {np.mean(values > threshold):.4f}")
            print(f"  threshold {threshold:.4g}: " + ", ".join(cells))

    print(f"\nas built at FIRST_THRESHOLD {dm.FIRST_THRESHOLD / 256:.3f}, GUARD_THRESHOLD "
          f"{dm.GUARD_THRESHOLD / 256:.3f}, DETECT_THRESHOLD 6.5 (empty slots set the estimate, so they are shown as first windows only)")
    for label, table in built.items():
        cells = []
        for name, values in table.items():
            rate = np.mean(values)
            cells.append(f"{name} {'miss' if name in ('burst', 'neighbours') else 'false'} "
                         f"{1 - rate if name in ('burst', 'neighbours') else rate:.4f}")
        print(f"  {label}: " + ", ".join(cells))


if __name__ == "__main__":
    main()
