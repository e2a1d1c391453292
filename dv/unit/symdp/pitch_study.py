#!/usr/bin/env python3
"""Es/N0 reports of QPSK bursts through the tracking and demapper models at short pilot pitches."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "demap"))
import symdp_model as model  # noqa: E402
import demap_model  # noqa: E402

HISTORY = 2 * 32 + 12
AMPLITUDE = 400.0
GARDNER_GAIN = 64
GAMMA = 2.85


def run(pitch, pilot_length, data_symbols, uw_length, esn0_db, seed, minimum, apsk):
    rng = np.random.default_rng(seed)
    uw_bits = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | \
        (int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
    kinds, segments = model.layout(uw_length, pitch, pilot_length, data_symbols)
    total = len(kinds)

    # Draw the symbols
    bits = rng.integers(0, 2, size=(total, 2))
    symbols = np.full(total, (1 + 1j) / math.sqrt(2))
    for n in range(uw_length):
        a, b = model.uw_reference(uw_bits, n)
        symbols[n] = (a + 1j * b) / math.sqrt(2)
    data = np.flatnonzero(kinds == 1)
    symbols[data] = ((1 - 2 * bits[data, 0]) + 1j * (1 - 2 * bits[data, 1])) / math.sqrt(2)
    if apsk:
        inner = math.sqrt(16.0 / (4.0 + 12.0 * GAMMA ** 2))
        points = rng.integers(0, 16, size=total)
        for n in data:
            p = int(points[n])
            if p < 4:
                symbols[n] = inner * np.exp(1j * (math.pi / 4 + p * math.pi / 2))
            else:
                symbols[n] = GAMMA * inner * np.exp(1j * (math.pi / 12 + (p - 4) * math.pi / 6))

    # Shape and impair the burst
    start_sample = HISTORY + int(rng.integers(-64, 65))
    tau = float(rng.uniform(0.0, 1.0))
    sample_count = HISTORY + 2 * (total - 1) + HISTORY + 1
    freq_sample = float(rng.uniform(-0.02, 0.02)) / 2.0
    phase0 = float(rng.uniform(-math.pi, math.pi))
    samples_i, samples_q = model.shape_burst(symbols, start_sample, tau, sample_count, AMPLITUDE, freq_sample,
                                             phase0, esn0_db, rng)

    # Take coarse estimates with residual errors
    taps = model.mf_taps()
    timing_fraction = int(np.clip(math.floor((tau + rng.uniform(-0.08, 0.08)) * 256), 0, 255))
    frequency = int(round((freq_sample + rng.uniform(-1e-4, 1e-4)) * 2 ** 24))
    phase = int(round((phase0 + rng.uniform(-0.3, 0.3)) * 65536 / (2 * math.pi))) & 0xFFFF
    response = AMPLITUDE * sum(taps[abs(k)] / 32768.0 * float(model.rrc(np.array([k / 2.0]), 0.25)[0])
                               for k in range(-8, 9))
    gain = int(round(4096 * 256 / response))
    burst = dict(uw_length=uw_length, pilot_pitch=pitch, pilot_length=pilot_length,
                 data_symbols=data_symbols, start_sample=start_sample, timing_fraction=timing_fraction,
                 frequency=frequency, phase=phase, gain=gain, modulation=2 if apsk else 0)

    # Run the datapath and tracking
    kinds, segments, dp = model.datapath(samples_i, samples_q, burst, taps, GARDNER_GAIN)
    saved = model.REFINE_MINIMUM
    if minimum is not None:
        model.REFINE_MINIMUM = minimum
    tr = model.tracking(dp, kinds, segments, burst, uw_bits)
    model.REFINE_MINIMUM = saved

    # Measure the phase error left on the data symbols against the true residual phase
    position = start_sample + tau + 2.0 * data
    estimate = 2 * math.pi * (phase / 65536.0 + frequency / 2.0 ** 24 * (position - start_sample))
    true = phase0 + 2 * math.pi * freq_sample * (position - start_sample)
    rotation = np.angle((tr[data, 0] + 1j * tr[data, 1]) / (dp[data, 0] + 1j * dp[data, 1]))
    residual = np.angle(np.exp(1j * (rotation + true - estimate)))
    phase_error = math.degrees(math.sqrt(np.mean(residual ** 2)))
    if apsk:
        return dict(phase=phase_error)

    # Run the demapper and form the disagreement of a converged codeword
    demapper = demap_model.Burst(modulation=0, uw=[(uw_bits >> (2 * n)) & 3 for n in range(uw_length)])
    disagreement = 0
    for n in range(total):
        llrs = demapper.symbol(int(kinds[n]), int(tr[n, 0]), int(tr[n, 1]))
        if llrs is not None:
            for lane in range(2):
                if (llrs[lane] < 0) != bool(bits[n, lane]):
                    disagreement += abs(llrs[lane])

    # Measure the true signal-to-noise ratio of the data symbols leaving tracking
    got = (tr[data, 0] + 1j * tr[data, 1]) / model.SYMBOL_ONE
    ideal = symbols[data]
    fit = np.vdot(ideal, got) / np.vdot(ideal, ideal)
    noise = np.mean(np.abs(got - fit * ideal) ** 2)
    radial = np.mean(np.real((got - fit * ideal) * np.conj(ideal)) ** 2)
    measured = 10 * math.log10(abs(fit) ** 2 / noise)
    radial_share = radial / noise
    return dict(aided=demapper.aided_esn0(disagreement) / 256.0, combined=demapper.esn0() / 256.0,
                blind=demapper.blind_esn0() / 256.0, known=demapper.known_esn0() / 256.0,
                measured=measured, radial=radial_share, phase=phase_error)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pitch", type=int, nargs="+", default=[1, 2, 4, 16])
    parser.add_argument("--pilot-length", type=int, default=1)
    parser.add_argument("--data", type=int, default=255)
    parser.add_argument("--uw", type=int, default=64)
    parser.add_argument("--esn0", type=float, nargs="+", default=[3.0, 6.0, 9.0, 12.0, 15.0])
    parser.add_argument("--bursts", type=int, default=16)
    parser.add_argument("--minimum", type=int, nargs="+", default=[None],
                        help="fewest data symbols of a refined segment (the model's own when omitted, 1 as before)")
    parser.add_argument("--seed", type=int, default=4100)
    parser.add_argument("--apsk", action="store_true", help="16APSK data, phase error only")
    arguments = parser.parse_args(argv)
    print("pitch_study: {} bursts a point, {} data symbols, UW {}, pilot blocks of {}".format(
        arguments.bursts, arguments.data, arguments.uw, arguments.pilot_length), flush=True)
    for minimum in arguments.minimum:
        for pitch in arguments.pitch:
            for esn0_db in arguments.esn0:
                rows = [run(pitch, arguments.pilot_length, arguments.data, arguments.uw, esn0_db,
                            arguments.seed + k, minimum, arguments.apsk) for k in range(arguments.bursts)]
                mean = {name: float(np.mean([row[name] for row in rows])) for name in rows[0]}
                if arguments.apsk:
                    print("pitch_study: minimum {} pitch {:3d} {:5.1f} dB  16APSK phase error {:5.2f} deg rms".format(
                        "model" if minimum is None else minimum, pitch, esn0_db, mean["phase"]), flush=True)
                    continue
                worst = max(rows, key=lambda row: abs(row["aided"] - esn0_db))["aided"]
                print("pitch_study: minimum {} pitch {:3d} {:5.1f} dB  symbols {:6.2f} dB (radial share {:.2f})  "
                      "phase {:5.2f} deg  aided {:6.2f} (worst {:6.2f})  combined {:6.2f}  blind {:6.2f}  known {:6.2f}".format(
                          "model" if minimum is None else minimum, pitch, esn0_db, mean["measured"],
                          mean["radial"], mean["phase"], mean["aided"], worst, mean["combined"], mean["blind"],
                          mean["known"]), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
