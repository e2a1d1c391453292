#!/usr/bin/env python3
# Coarse estimator test cases and their reference estimates

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "detect"))
import coarse_model as cm  # noqa: E402
import detect_cases as dc  # noqa: E402
import detect_model as dm  # noqa: E402


def wrap16(angle):
    return int(np.round(angle / (2 * np.pi) * 65536)) & 0xFFFF


def write_case(folder, name, uws, taps, slots):
    path = os.path.join(folder, name)
    os.makedirs(path, exist_ok=True)
    pulse_gain = sum(int(taps[abs(m)]) / 32768 * dm.rrc(np.array([m / 2]))[0] / np.sqrt(2)
                     for m in range(-8, 9))
    freq_errors = []
    with open(os.path.join(path, "samples.hex"), "w") as samples, \
            open(os.path.join(path, "bursts.hex"), "w") as bursts:
        for number, (xi, xq, info, entry, lag, esn0, check_truth) in enumerate(slots):
            uw_bits = uws[entry] & ((1 << 256) - 1)
            est = cm.estimate(xi, xq, uw_bits, dc.UW_LENGTHS[entry], lag, taps)
            truth_amp = info["scale"] * np.sqrt(10 ** (esn0 / 10)) * pulse_gain
            truth_phase = info["phase"] + np.pi * info["freq"] * (est["start_sample"] - dm.S0 - info["start"])
            freq_errors.append(est["freq"] - info["freq"])
            fields = [(entry, 8), (lag & 0xFF, 8), (int(check_truth), 8), (0, 8), (0x0A00 + number, 16),
                      (int(np.round(est["timing"] * 256)), 32), (int(np.round(est["freq"] * 2 ** 24)), 32),
                      (wrap16(est["phase"]), 16), (min(int(np.round(2 ** 20 / est["amplitude"])), 0xFFFF), 16),
                      (int(np.round(info["start"] * 256)), 32), (int(np.round(info["freq"] * 2 ** 24)), 32),
                      (wrap16(truth_phase), 16), (min(int(np.round(2 ** 20 / truth_amp)), 0xFFFF), 16)]
            value = 0
            position = 0
            for field, width in fields:
                value |= (field & ((1 << width) - 1)) << position
                position += width
            bursts.write(f"{value:064x}\n")
            for word in dm.pack_words(xi, xq):
                samples.write(f"{word:024x}\n")
    with open(os.path.join(path, "uw.hex"), "w") as table:
        for entry in range(8):
            table.write(f"{(dc.UW_LENGTHS[entry] << 256) | (uws[entry] & ((1 << 256) - 1)):066x}\n")
    with open(os.path.join(path, "taps.hex"), "w") as table:
        for tap in taps:
            table.write(f"{int(tap) & 0xFFFF:04x}\n")
    with open(os.path.join(path, "params.hex"), "w") as params:
        params.write(f"{len(slots):08x}\n")
    errors = np.array(freq_errors)
    print(f"{name}: {len(slots)} bursts, reference frequency error rms {np.sqrt(np.mean(errors ** 2)):.2e} "
          f"cycles/symbol", flush=True)


def main():
    folder = sys.argv[1]
    rng = np.random.default_rng(2027)
    uws = dc.uw_table(rng)
    taps = cm.mf_taps()

    # Mixed lengths and levels, timing anywhere, detector lag off by up to one sample
    slots = []
    for number in range(40):
        entry = int(rng.integers(0, 8))
        esn0 = rng.uniform(3, 15)
        start = rng.uniform(-63, 63)
        lag = int(np.round(start)) + (int(rng.integers(-1, 2)) if number % 4 == 3 else 0)
        xi, xq, info = dm.make_slot(rng, uws[entry], dc.UW_LENGTHS[entry], esn0, True, start=start,
                                    scale=rng.uniform(250, 420))
        slots.append((xi, xq, info, entry, lag, esn0, False))
    write_case(folder, "basic", uws, taps, slots)

    # High level, compared with the impairments themselves, including the window edges
    slots = []
    for number in range(24):
        entry = [0, 4, 7, 1][number % 4]
        start = [-64.0, 64.0, rng.uniform(-64, 64), rng.uniform(-64, 64)][number % 4]
        lag = int(np.round(start))
        xi, xq, info = dm.make_slot(rng, uws[entry], dc.UW_LENGTHS[entry], 25.0, True, start=start,
                                    scale=40.0)
        slots.append((xi, xq, info, entry, lag, 25.0, True))
    write_case(folder, "truth", uws, taps, slots)

    # Rate-1/5 operating point, for the frequency error against the bound
    slots = []
    for number in range(300):
        start = rng.uniform(-63, 63)
        xi, xq, info = dm.make_slot(rng, uws[0], 128, -3.0, True, start=start,
                                    freq=rng.uniform(-0.02, 0.02))
        slots.append((xi, xq, info, 0, int(np.round(start)), -3.0, False))
    write_case(folder, "low_snr", uws, taps, slots)

    # Shortest unique word at 3 dB
    slots = []
    for number in range(200):
        start = rng.uniform(-63, 63)
        xi, xq, info = dm.make_slot(rng, uws[2], 32, 3.0, True, start=start, freq=rng.uniform(-0.02, 0.02))
        slots.append((xi, xq, info, 2, int(np.round(start)), 3.0, False))
    write_case(folder, "short_uw", uws, taps, slots)

    # Timing against the impairments at a high level, every fraction of a sample. The other
    # fields are held to the reference only, because the gain's known error reaches 8% here.
    slots = []
    for number in range(128):
        start = rng.uniform(-63, 63)
        xi, xq, info = dm.make_slot(rng, uws[0], 128, 25.0, True, start=start, scale=40.0,
                                    freq=rng.uniform(-0.02, 0.02))
        slots.append((xi, xq, info, 0, int(np.round(start)), 25.0, False))
    write_case(folder, "timing_truth", uws, taps, slots)

    # Rate-1/5 operating point with the frequency near the edge of the detector's range
    slots = []
    for number in range(200):
        start = rng.uniform(-64, 64)
        freq = rng.choice([-1, 1]) * rng.uniform(0.02, 0.025)
        xi, xq, info = dm.make_slot(rng, uws[0], 128, -3.0, True, start=start, freq=freq)
        slots.append((xi, xq, info, 0, int(np.round(start)), -3.0, False))
    write_case(folder, "edge_frequency", uws, taps, slots)

    # Rate-1/5 operating point at the top-level testbench's noise level of 40 LSB rms
    slots = []
    for number in range(200):
        start = rng.uniform(-64, 64)
        xi, xq, info = dm.make_slot(rng, uws[0], 128, -3.0, True, start=start, scale=40.0,
                                    freq=rng.uniform(-0.025, 0.025))
        slots.append((xi, xq, info, 0, int(np.round(start)), -3.0, False))
    write_case(folder, "low_level", uws, taps, slots)


if __name__ == "__main__":
    main()
