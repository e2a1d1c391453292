"""Floating-point reference chain for the implementation loss."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np
from py3gpp import nrLDPCDecode

from . import case, channel, code, modem, randomplan, receiver, spec

# Chains of the attribution, each one impairment of the instance added to the ideal receiver
VARIANTS = ("ideal", "pilot_phase", "nms", "fixed", "pilot_fixed")
LLR_UNITS_PER_NAT = 4
LLR_MAX = 31
FIXED_FILLER = 31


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


def derotate_and_filter(samples, first_symbol_sample, total_symbols, amplitude, frequency, phase):
    """Ideal receiver: derotate with the true frequency and phase, then matched filter at the true timing.

    Derotating ahead of the filter, as the datapath's NCO does, keeps the filter matched to the
    pulse at any frequency offset.
    """
    index = np.arange(len(samples), dtype=float)
    rotation = np.exp(-1j * (2 * math.pi * frequency * (index - first_symbol_sample) / 2 + phase))
    positions = first_symbol_sample + 2 * np.arange(total_symbols)
    return receiver.matched_output(samples * rotation, positions) / amplitude


def burst_layout(uw_length, data_symbols, pilot_pitch, pilot_length):
    """Symbol indices of the UW, of each pilot block and of the data."""
    blocks = []
    position = uw_length
    for first in range(0, data_symbols, pilot_pitch):
        position += min(pilot_pitch, data_symbols - first)
        blocks.append(np.arange(position, position + pilot_length))
        position += pilot_length
    data = receiver.data_positions(uw_length, data_symbols, pilot_pitch, pilot_length)
    return np.arange(uw_length), blocks, data


def pilot_phase(symbols, reference, uw, blocks):
    """Phase of each symbol interpolated linearly between the UW and pilot block estimates."""
    times, phases = [], []
    for indices in [uw] + blocks:
        estimate = np.angle(np.sum(symbols[indices] * np.conj(reference[indices])))
        if phases:
            estimate = phases[-1] + (estimate - phases[-1] + math.pi) % (2 * math.pi) - math.pi
        times.append(np.mean(indices))
        phases.append(estimate)
    return np.interp(np.arange(len(symbols)), times, phases)


def quantize_llrs(llrs):
    """Six-bit LLRs with the demapper's scale of four units a natural-log unit."""
    return np.clip(np.round(llrs * LLR_UNITS_PER_NAT), -LLR_MAX, LLR_MAX)


def decode_fixed(llrs, params, iterations=spec.MAX_ITERATIONS):
    """Six-bit LLRs through the fixed-point model of the engine, rows in natural order."""
    # Import the engine's model from its unit testbench
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "unit" / "ldpc"))
    from ldpc_model import decode

    buffer = quantize_llrs(code.rate_recover(llrs, params))
    buffer = np.clip(buffer, -LLR_MAX, LLR_MAX)
    filler_start = params.k_prime - 2 * params.zc
    buffer[filler_start : params.k - 2 * params.zc] = FIXED_FILLER
    app = np.concatenate([np.zeros(2 * params.zc), buffer]).reshape(52, params.zc).astype(int)
    hard, used, _ = decode(app, params.zc, code.lifting_set(params.zc), params.rows, iterations, True,
                           list(range(params.rows)))
    block = np.asarray(hard).reshape(-1)[: params.k_prime].astype(int)
    return block, code.crc24a_ok(block), int(used)


def decode_nms(llrs, params, iterations=spec.MAX_ITERATIONS, factor=0.75):
    """py3gpp's layered decoder with its normalized min-sum check update."""
    buffer = code.rate_recover(llrs, params)
    decoded, used = nrLDPCDecode(buffer[:, None], 2, iterations, Algorithm="Normalized min-sum", ScalingFactor=factor)
    block = decoded[: params.k_prime, 0].astype(int)
    return block, code.crc24a_ok(block), int(used)


def expand(definition):
    """A slot definition expanded to bursts, as the case builder does."""
    return randomplan.expand_slots(definition) if "slots" in definition else definition


def case_stream(definition):
    """The built case and the sample stream that its files hold."""
    built = case.Case(expand(definition))
    built.build_plan()
    return built, built.build_stream()


def case_outcomes(definition, variants=("ideal",)):
    """Decode every burst of a case from the samples that the testbench plays.

    Returns the burst tags in transmission order and, per variant, one flag a burst that is set
    when the burst fails its CRC or decodes to another payload.
    """
    built, stream = case_stream(definition)
    outcomes = {variant: [] for variant in variants}
    tags = [burst["descriptor"].tag for burst in built.transmissions]
    carriers = {}
    for burst in built.transmissions:
        carrier = burst["carrier"]
        if carrier not in carriers:
            select = stream["carrier"] == carrier
            ticks = stream["tick"][select]
            assert np.all(np.diff(ticks) == spec.sample_ticks(burst["rate"])), "carrier rate changes in the case"
            carriers[carrier] = (ticks[0], stream["i"][select] + 1j * stream["q"][select])
        first_tick, samples = carriers[carrier]
        descriptor = burst["descriptor"]
        sample = spec.sample_ticks(burst["rate"])

        # Cut the burst with the pulse span on both sides
        position = (burst["first_symbol_tick"] - first_tick) / sample
        start = max(0, int(position) - 4 * channel.PULSE_HALF_SPAN)
        stop = int(position) + 2 * len(burst["symbols"]) + 4 * channel.PULSE_HALF_SPAN
        symbols = derotate_and_filter(samples[start:stop], position - start, len(burst["symbols"]),
                                      burst["amplitude"], burst["frequency"], burst["phase"])
        uw_length = built.uw_lengths[descriptor.uw_index]
        uw, blocks, data = burst_layout(uw_length, descriptor.data_symbols, descriptor.pilot_pitch,
                                        descriptor.pilot_length)
        noise_variance = (built.settings["noise_rms"] / burst["amplitude"]) ** 2
        ratio = built.apsk_ratio[descriptor.rate_index]
        labels = built.apsk_labels[descriptor.rate_index]
        params = code.code_params(descriptor.payload_bits, descriptor.data_symbols,
                                  spec.BITS_PER_SYMBOL[burst["modulation"]])
        for variant in variants:
            received = symbols
            if variant.startswith("pilot"):
                received = symbols * np.exp(-1j * pilot_phase(symbols, burst["symbols"], uw, blocks))
            llrs = modem.demap_maxlog(received[data], noise_variance, burst["modulation"], ratio, labels)
            if variant in ("fixed", "pilot_fixed"):
                block, ok, _ = decode_fixed(llrs, params)
            elif variant == "nms":
                block, ok, _ = decode_nms(llrs, params)
            else:
                block, ok, _ = code.decode_float(llrs, params)
            failed = not ok or not np.array_equal(block[: descriptor.payload_bits], burst["payload"])
            outcomes[variant].append(failed)
    return tags, outcomes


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
