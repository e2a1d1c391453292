# Burst generator for the symbol datapath testbench

import math
import os
import sys

import numpy as np

import symdp_model as model

S0 = 2 * 32 + 12
UW_ENTRIES = 8

# Layouts and impairments of the stored bursts
CASES = [
    dict(uw=64, pitch=256, pilots=4, data=700, esn0=20.0, freq=0.02, seed=11),
    dict(uw=32, pitch=32, pilots=2, data=256, esn0=15.0, freq=-0.015, seed=12),
    dict(uw=32, pitch=32, pilots=2, data=256, esn0=15.0, freq=0.018, seed=13),
    dict(uw=128, pitch=100, pilots=15, data=350, esn0=12.0, freq=-0.02, seed=14),
    dict(uw=48, pitch=1, pilots=1, data=80, esn0=18.0, freq=0.005, seed=15),
    dict(uw=32, pitch=64, pilots=3, data=130, esn0=6.0, freq=0.01, seed=16),
    dict(uw=64, pitch=256, pilots=2, data=1200, esn0=15.0, freq=-0.01, seed=17),
    dict(uw=64, pitch=256, pilots=15, data=768, esn0=15.0, freq=0.015, seed=18),
    dict(uw=64, pitch=128, pilots=4, data=600, esn0=18.0, freq=0.01, seed=19, apsk=True),
    dict(uw=32, pitch=200, pilots=2, data=400, esn0=22.0, freq=-0.02, seed=20, apsk=True, residual=4e-4),
    dict(uw=64, pitch=64, pilots=4, data=200, esn0=15.0, freq=0.025, seed=21, lag=-65, tau=0.9),
    dict(uw=64, pitch=128, pilots=4, data=500, esn0=14.0, freq=-0.012, seed=22, psk8=True),
    dict(uw=64, pitch=256, pilots=4, data=180, esn0=15.0, freq=0.01, seed=23, apsk=True),
    dict(uw=32, pitch=64, pilots=3, data=200, esn0=16.0, freq=-0.012, seed=24),
    dict(uw=32, pitch=1, pilots=2, data=200, esn0=18.0, freq=0.008, seed=25),
    dict(uw=32, pitch=4, pilots=2, data=800, esn0=18.0, freq=-0.006, seed=26),
    dict(uw=32, pitch=16, pilots=2, data=1600, esn0=18.0, freq=0.012, seed=27),
    dict(uw=48, pitch=24, pilots=4, data=1440, esn0=18.0, freq=-0.015, seed=28),
    dict(uw=64, pitch=1, pilots=1, data=255, esn0=12.0, freq=-0.016, seed=29),
    # Bursts read in their first chunk: two periods, and one period whose last symbol centre lies
    # on a sample
    dict(uw=64, pitch=256, pilots=15, data=512, esn0=20.0, freq=0.01, seed=30, tau=0.25),
    dict(uw=64, pitch=256, pilots=15, data=256, esn0=20.0, freq=-0.01, seed=31, tau=0.0),
    # Chunk order by layout: two periods read on to the first block (one-symbol blocks, a short
    # second period, and a period of 34 symbols that takes the UW's step), two periods of one data
    # symbol, one short period, and three short periods
    dict(uw=32, pitch=16, pilots=1, data=30, esn0=18.0, freq=0.012, seed=32),
    dict(uw=64, pitch=32, pilots=2, data=50, esn0=20.0, freq=-0.008, seed=33, apsk=True),
    dict(uw=32, pitch=1, pilots=1, data=2, esn0=18.0, freq=0.006, seed=34),
    dict(uw=32, pitch=8, pilots=1, data=8, esn0=18.0, freq=-0.01, seed=35, tau=0.5),
    dict(uw=32, pitch=24, pilots=4, data=60, esn0=18.0, freq=0.01, seed=36),
]

GAMMA = 2.75
DD_GAIN = 48

GARDNER_GAIN = 64


def hex_line(value, digits):
    return format(value & ((1 << (4 * digits)) - 1), "0{}x".format(digits))


def make_burst(case, uw_table, taps, index):
    rng = np.random.default_rng(case["seed"])
    kinds, segments = model.layout(case["uw"], case["pitch"], case["pilots"], case["data"])
    total = len(kinds)
    uw_index = index % UW_ENTRIES
    uw_bits = uw_table[uw_index]

    # Draw the symbols
    symbols = np.zeros(total, dtype=complex)
    for n in range(case["uw"]):
        a, b = model.uw_reference(uw_bits, n)
        symbols[n] = (a + 1j * b) / math.sqrt(2)
    data_bits = rng.integers(0, 2, size=(total, 2))
    points = rng.integers(0, 16, size=total)
    inner = math.sqrt(16.0 / (4.0 + 12.0 * GAMMA ** 2))
    for n in range(case["uw"], total):
        if kinds[n] != 1:
            symbols[n] = (1 + 1j) / math.sqrt(2)
        elif case.get("psk8"):
            symbols[n] = np.exp(1j * math.pi / 4 * int(points[n] & 7))
        elif case.get("apsk"):
            p = int(points[n])
            if p < 4:
                symbols[n] = inner * np.exp(1j * (math.pi / 4 + p * math.pi / 2))
            else:
                symbols[n] = GAMMA * inner * np.exp(1j * (math.pi / 12 + (p - 4) * math.pi / 6))
        else:
            symbols[n] = ((1 - 2 * data_bits[n, 0]) + 1j * (1 - 2 * data_bits[n, 1])) / math.sqrt(2)

    # Place the burst in its window
    lag = int(rng.integers(-64, 65))
    tau = float(rng.uniform(0.0, 1.0))
    # Take a fixed place where the case gives one, such as a start just before the first lag
    lag = case.get("lag", lag)
    tau = case.get("tau", tau)
    start_sample = S0 + lag
    sample_count = S0 + 2 * (total - 1) + 2 * 32 + 12 + 1
    amplitude = 400.0
    freq_sample = case["freq"] / 2.0
    phase0 = float(rng.uniform(-math.pi, math.pi))

    # Shape, shift and impair
    samples_i, samples_q = model.shape_burst(symbols, start_sample, tau, sample_count, amplitude, freq_sample,
                                             phase0, case["esn0"], rng)

    # Coarse estimates with residual errors
    timing_fraction = int(np.clip(math.floor((tau + rng.uniform(-0.08, 0.08)) * 256), 0, 255))
    residual = case.get("residual", 1e-4)
    frequency = int(round((freq_sample + rng.uniform(-residual, residual)) * 2 ** 24))
    phase = int(round((phase0 + rng.uniform(-0.3, 0.3)) * 65536 / (2 * math.pi))) & 0xFFFF
    response = amplitude * sum(taps[abs(k)] / 32768.0 * float(model.rrc(np.array([k / 2.0]), 0.25)[0])
                               for k in range(-8, 9))
    gain = int(round(4096 * 256 / response))

    burst = dict(uw_length=case["uw"], pilot_pitch=case["pitch"], pilot_length=case["pilots"],
                 data_symbols=case["data"], pilot_blocks=len(segments) - 1, total_symbols=total,
                 sample_count=sample_count, start_sample=start_sample, timing_fraction=timing_fraction,
                 frequency=frequency, phase=phase, gain=gain, uw_index=uw_index,
                 end_time=1000 * index + total, rate_k=2, words=(sample_count + 3) // 4,
                 modulation=2 if case.get("apsk") else 1 if case.get("psk8") else 0)
    return burst, samples_i, samples_q, symbols


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(5)
    uw_table = [int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) |
                (int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
                for _ in range(UW_ENTRIES)]
    uw_table = [u & ((1 << 256) - 1) for u in uw_table]
    taps = model.mf_taps()

    # Write the configuration
    with open(os.path.join(out_dir, "config.hex"), "w") as f:
        for tap in taps:
            f.write(hex_line(int(tap), 4) + "\n")
        for u in uw_table:
            f.write(hex_line(u, 64) + "\n")
        f.write(hex_line(GARDNER_GAIN, 4) + "\n")
        f.write(hex_line(DD_GAIN, 4) + "\n")

    fields = ["uw_length", "pilot_pitch", "pilot_length", "data_symbols", "pilot_blocks", "total_symbols",
              "sample_count", "start_sample", "timing_fraction", "frequency", "phase", "gain", "uw_index",
              "end_time", "rate_k", "words", "modulation", "exact_need"]
    with open(os.path.join(out_dir, "bursts.hex"), "w") as fb:
        for index, case in enumerate(CASES):
            burst, samples_i, samples_q, symbols = make_burst(case, uw_table, taps, index)

            # Run the reference chain and find the last sample that the last symbol uses
            offsets = []
            kinds, segments, dp = model.datapath(samples_i, samples_q, burst, taps, GARDNER_GAIN, offsets)
            last_position = (burst["start_sample"] << 16) + (burst["timing_fraction"] << 8) + \
                ((burst["total_symbols"] - 1) << 17) + offsets[-1]
            # The interpolator reads y[m + 2], and the filter reaches half its taps beyond that
            burst["exact_need"] = (last_position >> 16) + 2 + model.MF_TAPS // 2
            for name in fields:
                fb.write(hex_line(burst[name], 8) + "\n")

            # Pack the pool words
            pad = (-len(samples_i)) % 4
            si = np.concatenate([samples_i, np.zeros(pad, dtype=np.int64)])
            sq = np.concatenate([samples_q, np.zeros(pad, dtype=np.int64)])
            with open(os.path.join(out_dir, "words_{}.hex".format(index)), "w") as f:
                for w in range(len(si) // 4):
                    word = 0
                    for j in range(4):
                        sample = ((int(sq[4 * w + j]) & 0xFFF) << 12) | (int(si[4 * w + j]) & 0xFFF)
                        word |= sample << (24 * j)
                    f.write(hex_line(word, 24) + "\n")

            tr = model.tracking(dp, kinds, segments, burst, uw_table[burst["uw_index"]])
            pilot_only = tr
            if burst["modulation"] == 2:
                tr = model.decision_directed(tr, kinds, segments, DD_GAIN)
            with open(os.path.join(out_dir, "dp_{}.hex".format(index)), "w") as f:
                for n in range(len(kinds)):
                    line = (int(kinds[n]) << 64) | ((int(dp[n, 3]) & 0xFFFF) << 48) | \
                           ((int(dp[n, 2]) & 0xFFFF) << 32) | ((int(dp[n, 1]) & 0xFFFF) << 16) | \
                           (int(dp[n, 0]) & 0xFFFF)
                    f.write(hex_line(line, 18) + "\n")
            with open(os.path.join(out_dir, "sent_{}.hex".format(index)), "w") as f:
                for n in range(len(kinds)):
                    sent_i = int(round(symbols[n].real * model.SYMBOL_ONE))
                    sent_q = int(round(symbols[n].imag * model.SYMBOL_ONE))
                    f.write(hex_line(((sent_q & 0xFFFF) << 16) | (sent_i & 0xFFFF), 8) + "\n")
            with open(os.path.join(out_dir, "tr_{}.hex".format(index)), "w") as f:
                for n in range(len(kinds)):
                    f.write(hex_line(((int(tr[n, 1]) & 0xFFFF) << 16) | (int(tr[n, 0]) & 0xFFFF), 8) + "\n")

            # Report the model's own quality against the transmitted symbols
            ideal = symbols * model.SYMBOL_ONE
            evm = []
            for result in (pilot_only, tr):
                got = result[:, 0] + 1j * result[:, 1]
                evm.append(10 * math.log10(np.mean(np.abs(got - ideal) ** 2) / model.SYMBOL_ONE ** 2))
            print("burst {}: {} symbols, {} segments, start {}, model EVM {:.1f} dB, {:.1f} dB after refinement".format(
                index, len(kinds), len(segments), burst["start_sample"], evm[0], evm[1]))


if __name__ == "__main__":
    main()
