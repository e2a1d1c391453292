#!/usr/bin/env python3
"""Frequency and timing report errors of the coarse estimator model at the acquisition point."""

import argparse
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "detect"))
import coarse_model as cm  # noqa: E402
import detect_model as dm  # noqa: E402

FREQUENCY_LIMIT = 0.004
DETECT_THRESHOLD = 0x0680
NOISE_SHIFT = 2


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--esn0", type=float, nargs="+", default=[-3.0])
    parser.add_argument("--uw", type=int, default=128)
    parser.add_argument("--frequency-max", type=float, default=0.025)
    parser.add_argument("--seed", type=int, default=45)
    arguments = parser.parse_args(argv)
    taps = cm.mf_taps()
    detector = dm.Detector(DETECT_THRESHOLD, NOISE_SHIFT)
    for esn0 in arguments.esn0:
        rng = np.random.default_rng(arguments.seed)
        uw_bits = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | (
            int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
        frequency_errors, timing_errors, truth, lag_errors = [], [], [], []
        for number in range(arguments.bursts):
            start = rng.uniform(-64, 64)
            freq = rng.uniform(-arguments.frequency_max, arguments.frequency_max)
            xi, xq, info = dm.make_slot(rng, uw_bits, arguments.uw, esn0, True, start=start, freq=freq)

            # Take the lag of the detector's peak, as the estimator gets it
            metric = detector.lag_metrics(xi, xq, uw_bits, arguments.uw)[0]
            lag = int(np.argmax(metric)) - dm.LAG_MAX
            est = cm.estimate(xi, xq, uw_bits, arguments.uw, lag, taps)
            frequency_errors.append(est["freq"] - info["freq"])
            timing_errors.append(est["timing"] - start)
            truth.append(freq)
            lag_errors.append(lag - start)
            if (number + 1) % 250 == 0:
                print(f"acquisition_study: {esn0:+.1f} dB {number + 1} of {arguments.bursts} bursts", flush=True)
        errors = np.array(frequency_errors)
        timing = np.array(timing_errors)
        truth = np.array(truth)
        lag_errors = np.array(lag_errors)
        outliers = np.abs(errors) > FREQUENCY_LIMIT
        inliers = errors[~outliers]
        bound = cm.crb_freq(esn0, arguments.uw)
        print(f"acquisition_study: {esn0:+.1f} dB UW {arguments.uw}, {arguments.bursts} bursts, frequency within "
              f"{arguments.frequency_max}: frequency rms {np.sqrt(np.mean(errors ** 2)):.2e}, rms without slips "
              f"{np.sqrt(np.mean(inliers ** 2)):.2e}, bound {bound:.2e}, 99th percentile "
              f"{np.percentile(np.abs(errors), 99):.2e} cycles/symbol", flush=True)
        print(f"acquisition_study: {esn0:+.1f} dB {int(outliers.sum())} errors over {FREQUENCY_LIMIT}, largest "
              f"{np.max(np.abs(errors)):.4f}; slip errors {np.round(errors[outliers], 4).tolist()}", flush=True)
        for low, high in ((0.0, 0.01), (0.01, 0.02), (0.02, 0.025)):
            band = (np.abs(truth) >= low) & (np.abs(truth) < high)
            print(f"acquisition_study: {esn0:+.1f} dB |frequency| {low:.3f} to {high:.3f}: {int(band.sum())} bursts, "
                  f"{int((outliers & band).sum())} over {FREQUENCY_LIMIT}", flush=True)
        for low, high in ((0.0, 0.5), (0.5, 1.0), (1.0, 1.5), (1.5, 1000.0)):
            band = (np.abs(lag_errors) >= low) & (np.abs(lag_errors) < high)
            print(f"acquisition_study: {esn0:+.1f} dB peak lag {low:.1f} to {high:.1f} samples from the start: "
                  f"{int(band.sum())} bursts, {int((outliers & band).sum())} frequency errors over "
                  f"{FREQUENCY_LIMIT}, timing rms {np.sqrt(np.mean(timing[band] ** 2)) if band.any() else 0.0:.3f} "
                  f"samples", flush=True)
        print(f"acquisition_study: {esn0:+.1f} dB timing rms {np.sqrt(np.mean(timing ** 2)):.3f}, 99th percentile "
              f"{np.percentile(np.abs(timing), 99):.3f} samples", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
