#!/usr/bin/env python3
"""16APSK packet errors of the loss format through chains of the bit-exact unit models."""

import argparse
import concurrent.futures
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "ldpc"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "symdp"))

import demap_model  # noqa: E402
import ldpc_model  # noqa: E402
import symdp_model  # noqa: E402
from ldpc_cases import LAYER_ROWS, lifting_set  # noqa: E402
from pbd_model import code, modem  # noqa: E402

PAYLOAD_BITS = 976
UW_LENGTH = 128
LLR_MAX = 31
SYMBOL_MAX = 32767
PILOT_PITCH = 200
PILOT_LENGTH = 4
GARDNER_GAIN = 16
DD_GAIN = 32
AMPLITUDE = 400.0
HISTORY = 2 * 32 + 12


def datapath_symbols(rng, uw_bits, data, esn0_db, taps, gain_error, dd_gain=DD_GAIN):
    """Samples with timing, frequency and phase offsets through the datapath and tracking models."""
    kinds, segments = symdp_model.layout(UW_LENGTH, PILOT_PITCH, PILOT_LENGTH, len(data))
    total = len(kinds)
    symbols = np.full(total, (1 + 1j) / math.sqrt(2))
    for n in range(UW_LENGTH):
        a, b = symdp_model.uw_reference(uw_bits, n)
        symbols[n] = (a + 1j * b) / math.sqrt(2)
    symbols[kinds == 1] = data

    # Shape and impair the burst
    lag = int(rng.integers(-64, 65))
    tau = float(rng.uniform(0.0, 1.0))
    start_sample = HISTORY + lag
    sample_count = HISTORY + 2 * (total - 1) + HISTORY + 1
    freq_sample = float(rng.uniform(-0.02, 0.02)) / 2.0
    phase0 = float(rng.uniform(-math.pi, math.pi))
    samples_i, samples_q = symdp_model.shape_burst(symbols, start_sample, tau, sample_count, AMPLITUDE,
                                                   freq_sample, phase0, esn0_db, rng)

    # Draw coarse estimates with residual errors and the given gain error
    timing_fraction = int(np.clip(math.floor((tau + rng.uniform(-0.08, 0.08)) * 256), 0, 255))
    frequency = int(round((freq_sample + rng.uniform(-1e-4, 1e-4)) * 2 ** 24))
    phase = int(round((phase0 + rng.uniform(-0.3, 0.3)) * 65536 / (2 * math.pi))) & 0xFFFF
    response = AMPLITUDE * sum(taps[abs(k)] / 32768.0 * float(symdp_model.rrc(np.array([k / 2.0]), 0.25)[0])
                               for k in range(-8, 9))
    gain = int(round(4096 * 256 * gain_error / response))
    burst = dict(uw_length=UW_LENGTH, pilot_pitch=PILOT_PITCH, pilot_length=PILOT_LENGTH, data_symbols=len(data),
                 start_sample=start_sample, timing_fraction=timing_fraction, frequency=frequency, phase=phase,
                 gain=gain, modulation=2)
    kinds, segments, dp = symdp_model.datapath(samples_i, samples_q, burst, taps, GARDNER_GAIN)
    tracked = symdp_model.tracking(dp, kinds, segments, burst, uw_bits)
    if dd_gain:
        tracked = symdp_model.decision_directed(tracked, kinds, segments, dd_gain)
    return kinds, tracked


def engine_decode(llrs, params):
    """Rate recovery with saturation to 6 bits, then the engine's fixed-point model."""
    selected = code.deinterleave(np.asarray(llrs), params.bits_per_symbol)
    filler_start = params.k_prime - 2 * params.zc
    positions = np.arange(params.n)
    is_filler = (positions >= filler_start) & (positions < params.k - 2 * params.zc)
    buffer = np.zeros(params.n, dtype=np.int64)
    np.add.at(buffer, np.resize(positions[~is_filler], params.e), selected)
    buffer = np.clip(buffer, -LLR_MAX, LLR_MAX)
    buffer[is_filler] = LLR_MAX
    app = np.concatenate([np.zeros(2 * params.zc, dtype=np.int64), buffer]).reshape(52, params.zc)
    hard, _, _ = ldpc_model.decode(app, params.zc, lifting_set(params.zc), params.rows, 10, True, LAYER_ROWS)
    return hard.reshape(-1)[:params.k_prime]


def fixed_symbols(values, gain):
    scaled = np.round(values * gain * demap_model.SYMBOL_ONE)
    return np.clip(scaled.real, -SYMBOL_MAX, SYMBOL_MAX).astype(int), np.clip(scaled.imag, -SYMBOL_MAX, SYMBOL_MAX).astype(int)


def fixed_llrs(received_uw, received, gain, ratio, labels):
    """The demapper's model: UW first for the LLR scale, then every data symbol."""
    burst = demap_model.Burst(2, ratio, labels)
    ui, uq = fixed_symbols(received_uw, gain)
    di, dq = fixed_symbols(received, gain)
    for i, q in zip(ui, uq):
        burst.symbol(0, int(i), int(q))
    llrs = []
    for i, q in zip(di, dq):
        llrs.extend(burst.symbol(1, int(i), int(q)))
    return llrs


def run_point(arguments):
    esn0_db, packets, seed, ratio, gains, symdp_gains, with_float = arguments
    rng = np.random.default_rng(seed)
    labels = modem.default_apsk_labels()
    data_symbols = code.data_symbols_for_rate(PAYLOAD_BITS, 0.75, 4)
    params = code.code_params(PAYLOAD_BITS, data_symbols, 4)
    noise_variance = 10 ** (-esn0_db / 10)
    sigma = math.sqrt(noise_variance / 2)
    errors = {"float": 0, "float6": 0} if with_float else {}
    errors.update({f"fixed{g:.3f}": 0 for g in gains})
    errors.update({f"symdp{g:.3f}": 0 for g in symdp_gains})
    taps = symdp_model.mf_taps()
    for packet in range(packets):
        payload = rng.integers(0, 2, PAYLOAD_BITS)
        block, _, bits = code.encode_payload(payload, params)
        symbols = modem.map_bits(bits, "16APSK", ratio, labels)
        uw = modem.qpsk_points(rng.integers(0, 2, 2 * UW_LENGTH))
        received = symbols + sigma * (rng.standard_normal(len(symbols)) + 1j * rng.standard_normal(len(symbols)))
        received_uw = uw + sigma * (rng.standard_normal(UW_LENGTH) + 1j * rng.standard_normal(UW_LENGTH))

        # Decode floating-point max-log LLRs with py3gpp
        llrs = modem.demap_maxlog(received, noise_variance, "16APSK", ratio, labels)
        if with_float:
            decoded, ok, _ = code.decode_float(llrs, params)
            errors["float"] += int(not ok or not np.array_equal(decoded, block))

            # Quantize the same LLRs to quarter natural-log units and 6 bits for the engine's model
            quantized = np.clip(np.round(4 * llrs), -LLR_MAX, LLR_MAX).astype(int)
            errors["float6"] += int(not np.array_equal(engine_decode(quantized, params), block))

        # Run the demapper model on exact symbols with a gain error
        for gain in gains:
            fixed = fixed_llrs(received_uw, received, gain, ratio, labels)
            errors[f"fixed{gain:.3f}"] += int(not np.array_equal(engine_decode(fixed, params), block))

        # Run the burst through the datapath and tracking models first
        for gain in symdp_gains:
            uw_bits = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | \
                (int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
            kinds, tracked = datapath_symbols(rng, uw_bits, symbols, esn0_db, taps, gain)
            burst = demap_model.Burst(2, ratio, labels)
            fixed = []
            for kind, (i, q) in zip(kinds, tracked):
                if kind != 2:
                    out = burst.symbol(int(kind), int(i), int(q))
                    if out:
                        fixed.extend(out)
            errors[f"symdp{gain:.3f}"] += int(not np.array_equal(engine_decode(fixed, params), block))
        if (packet + 1) % 25 == 0:
            print(f"apsk_study: {esn0_db:.2f} dB seed {seed}: {packet + 1} packets {errors}", flush=True)
    return esn0_db, errors


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--points", type=float, nargs="+", default=[11.4])
    parser.add_argument("--packets", type=int, default=120)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--split", type=int, default=1, help="seeds a point, run side by side")
    parser.add_argument("--seed", type=int, default=700)
    parser.add_argument("--ratio", type=int, default=modem.APSK_RATIO_DEFAULT[7])
    parser.add_argument("--gains", type=float, nargs="*", default=[1.0, 1.05],
                        help="gain errors of ideal symbols into the demapper's model")
    parser.add_argument("--no-float", action="store_true", help="leave out the floating-point stages")
    parser.add_argument("--symdp-gains", type=float, nargs="*", default=[1.0, 1.05],
                        help="coarse gain errors of bursts through the datapath and tracking models")
    arguments = parser.parse_args(argv)
    work = [(p, arguments.packets // arguments.split, arguments.seed + 10 * k + 1000 * n, arguments.ratio,
             arguments.gains, arguments.symdp_gains, not arguments.no_float) for n, p in enumerate(arguments.points) for k in range(arguments.split)]
    totals = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=arguments.jobs) as pool:
        for esn0_db, errors in pool.map(run_point, work):
            point = totals.setdefault(esn0_db, {})
            for key, value in errors.items():
                point[key] = point.get(key, 0) + value
    for esn0_db, errors in sorted(totals.items()):
        packets = (arguments.packets // arguments.split) * arguments.split
        print(f"apsk_study: {esn0_db:.2f} dB, {packets} packets: "
              + ", ".join(f"{key} {value}" for key, value in errors.items()), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
