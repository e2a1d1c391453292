"""Packet error rate of the floating-point reference chain on AWGN symbols."""

import argparse
import math
import sys

import numpy as np

from . import code, modem, spec


def packet_errors(modulation, payload_bits, code_rate, esn0_db, packets, seed, rate_index=7, ratio_q12=None, labels=None):
    """Count failed packets with exact symbols, max-log LLRs and py3gpp's layered decoder."""
    rng = np.random.default_rng(seed)
    bits_per_symbol = spec.BITS_PER_SYMBOL[modulation]
    data_symbols = code.data_symbols_for_rate(payload_bits, code_rate, bits_per_symbol)
    params = code.code_params(payload_bits, data_symbols, bits_per_symbol)
    ratio = modem.APSK_RATIO_DEFAULT[rate_index] if ratio_q12 is None else ratio_q12
    labels = modem.default_apsk_labels() if labels is None else labels
    noise_variance = 10 ** (-esn0_db / 10)
    errors = 0
    for _ in range(packets):
        payload = rng.integers(0, 2, payload_bits)
        _, _, bits = code.encode_payload(payload, params)
        symbols = modem.map_bits(bits, modulation, ratio, labels)
        noise = math.sqrt(noise_variance / 2) * (rng.standard_normal(len(symbols)) + 1j * rng.standard_normal(len(symbols)))
        llrs = modem.demap_maxlog(symbols + noise, noise_variance, modulation, ratio, labels)
        block, ok, _ = code.decode_float(llrs, params)
        if not ok or not np.array_equal(block[:payload_bits], payload):
            errors += 1
    return errors


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--modulation", default="QPSK", choices=sorted(spec.BITS_PER_SYMBOL))
    parser.add_argument("--payload", type=int, default=1000)
    parser.add_argument("--rate", type=float, default=0.5)
    parser.add_argument("--packets", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ratio", type=float, help="16APSK ring ratio, default that of rate index 7")
    parser.add_argument("esn0", type=float, nargs="+", help="Es/N0 points in dB")
    arguments = parser.parse_args(argv)
    for esn0_db in arguments.esn0:
        ratio = round(arguments.ratio * 4096) if arguments.ratio else None
        errors = packet_errors(arguments.modulation, arguments.payload, arguments.rate, esn0_db, arguments.packets,
                               arguments.seed, ratio_q12=ratio)
        print(f"{arguments.modulation} rate {arguments.rate} A={arguments.payload} Es/N0 {esn0_db:5.2f} dB: "
              f"{errors}/{arguments.packets} packets failed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
