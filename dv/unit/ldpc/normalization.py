#!/usr/bin/env python3
"""Packet error rate of the engine's fixed-point decoder for several check-message scalings,
against py3gpp's floating-point layered decoder, on AWGN max-log LLRs.

Every packet is decoded by every decoder from the same noise, so the counts are paired.
LLRs are quantized as the demapper does with an exact noise estimate (four units a
natural-log unit, saturated to +/-31), and rate recovery adds repeated bits with saturation.

Usage: normalization.py [--packets N] [--jobs N] [--curve NAME] [--points DB ...]
"""

import argparse
import concurrent.futures
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "rtl", "ldpc"))

import ldpc_model  # noqa: E402
from gen_bg2_schedule import SCHEDULE  # noqa: E402
from pbd_model import code, modem, spec  # noqa: E402

PAYLOAD_BITS = 976
LLR_MAX = 31
LLR_UNITS = 4.0
LAYER_ROWS = [row for row, _, _ in SCHEDULE]
SCALINGS = ["0.75", "0.8125", "0.875", "offset2"]
CURVES = {
    "qpsk_r12": dict(modulation="QPSK", code_rate=0.5, rate_index=0, points=[1.6, 1.8, 2.0, 2.2, 2.4]),
    "apsk16_r34": dict(modulation="16APSK", code_rate=0.75, rate_index=7,
                       points=[11.4, 11.8, 12.2]),
}


def engine_input(llrs, params):
    """Quantize, rate-recover and lay out the LLRs as the engine's 52 initial APP columns."""
    quantized = np.clip(np.round(LLR_UNITS * llrs), -LLR_MAX, LLR_MAX).astype(int)
    selected = code.deinterleave(quantized, params.bits_per_symbol)
    info_positions = params.k - 2 * params.zc
    filler_start = params.k_prime - 2 * params.zc
    positions = np.arange(params.n)
    is_filler = (positions >= filler_start) & (positions < info_positions)
    kept = positions[~is_filler]
    index = np.resize(kept, params.e)

    # Add repeated bits one at a time with saturation
    buffer = np.zeros(params.n, dtype=int)
    first = min(params.e, kept.size)
    buffer[index[:first]] = selected[:first]
    for position, value in zip(index[first:], selected[first:]):
        buffer[position] = max(-LLR_MAX, min(LLR_MAX, buffer[position] + value))
    buffer[is_filler] = LLR_MAX
    return np.concatenate([np.zeros(2 * params.zc, dtype=int), buffer]).reshape(52, params.zc)


def run_point(curve, esn0_db, packets, seed):
    """Count failed packets of every decoder at one Es/N0."""
    options = CURVES[curve]
    modulation = options["modulation"]
    bits_per_symbol = spec.BITS_PER_SYMBOL[modulation]
    data_symbols = code.data_symbols_for_rate(PAYLOAD_BITS, options["code_rate"], bits_per_symbol)
    params = code.code_params(PAYLOAD_BITS, data_symbols, bits_per_symbol)
    ratio = modem.APSK_RATIO_DEFAULT[options["rate_index"]]
    labels = modem.default_apsk_labels()
    ils = code.lifting_set(params.zc)
    noise_variance = 10 ** (-esn0_db / 10)
    rng = np.random.default_rng(seed)
    errors = {name: 0 for name in ["float"] + SCALINGS}
    for _ in range(packets):
        payload = rng.integers(0, 2, PAYLOAD_BITS)
        block, _, bits = code.encode_payload(payload, params)
        symbols = modem.map_bits(bits, modulation, ratio, labels)
        noise = math.sqrt(noise_variance / 2) * (rng.standard_normal(len(symbols))
                                                 + 1j * rng.standard_normal(len(symbols)))
        llrs = modem.demap_maxlog(symbols + noise, noise_variance, modulation, ratio, labels)

        decoded, ok, _ = code.decode_float(llrs, params)
        if not ok or not np.array_equal(decoded[:PAYLOAD_BITS], payload):
            errors["float"] += 1

        app = engine_input(llrs, params)
        for scaling in SCALINGS:
            hard, _, _ = ldpc_model.decode(app, params.zc, ils, params.rows, spec.MAX_ITERATIONS,
                                           True, LAYER_ROWS, scaling)
            if not np.array_equal(hard.ravel()[:params.k_prime], block):
                errors[scaling] += 1
    return curve, esn0_db, packets, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--packets", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--curve", choices=sorted(CURVES), action="append")
    parser.add_argument("--points", type=float, nargs="+", help="Es/N0 points in dB for every curve")
    arguments = parser.parse_args()
    curves = arguments.curve or list(CURVES)

    tasks = []
    for curve in curves:
        for index, esn0_db in enumerate(arguments.points or CURVES[curve]["points"]):
            tasks.append((curve, esn0_db, arguments.packets, arguments.seed + 1000 * index))
    print(f"normalization: {len(tasks)} points, {arguments.packets} packets each, "
          f"{arguments.jobs} processes", flush=True)

    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_point, *task) for task in tasks]
        for future in concurrent.futures.as_completed(futures):
            curve, esn0_db, packets, errors = future.result()
            results.append((curve, esn0_db, packets, errors))
            counts = "  ".join(f"{name} {count}" for name, count in errors.items())
            print(f"normalization: {curve} {esn0_db:5.2f} dB, failed of {packets}: {counts}", flush=True)

    # Print the table in curve and Es/N0 order
    print("curve       Es/N0  packets  " + "  ".join(f"{name:>8}" for name in ["float"] + SCALINGS))
    for curve, esn0_db, packets, errors in sorted(results, key=lambda item: (item[0], item[1])):
        rates = "  ".join(f"{100.0 * errors[name] / packets:7.2f}%" for name in ["float"] + SCALINGS)
        print(f"{curve:10} {esn0_db:6.2f}  {packets:7d}  {rates}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
