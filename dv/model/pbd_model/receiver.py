"""Ideal receiver for model self-checks: known timing, frequency and phase."""

import math

import numpy as np

from . import channel, code, modem, spec


def matched_output(samples, positions):
    """Matched filter output at fractional sample positions, with the long RRC pulse."""
    norm = channel.pulse_norm()
    span = 2 * channel.PULSE_HALF_SPAN
    out = np.zeros(len(positions), dtype=complex)
    base = np.floor(positions).astype(int)
    for offset in range(-span, span + 1):
        index = base + offset
        valid = (index >= 0) & (index < len(samples))
        out[valid] += samples[index[valid]] * channel.rrc((positions[valid] - index[valid]) / 2) * norm
    return out


def receive(samples, first_symbol_sample, total_symbols, amplitude, frequency, phase):
    """Symbols of a burst from one carrier's samples, derotated and scaled to unit energy."""
    positions = first_symbol_sample + 2 * np.arange(total_symbols)
    symbols = matched_output(samples, positions)
    rotation = np.exp(-1j * (2 * math.pi * frequency * (positions - first_symbol_sample) / 2 + phase))
    return symbols * rotation / amplitude


def data_positions(uw_length, data_symbols, pilot_pitch, pilot_length):
    """Indices of the data symbols within a burst."""
    indices = []
    position = uw_length
    for first in range(0, data_symbols, pilot_pitch):
        count = min(pilot_pitch, data_symbols - first)
        indices.extend(range(position, position + count))
        position += count + pilot_length
    return np.array(indices)


def decode_burst(symbols, descriptor, modulation, noise_variance, ratio_q12=None, labels=None):
    """Max-log demap and float decode; returns (payload bits, CRC ok)."""
    bits_per_symbol = spec.BITS_PER_SYMBOL[modulation]
    params = code.code_params(descriptor.payload_bits, descriptor.data_symbols, bits_per_symbol)
    llrs = modem.demap_maxlog(symbols, noise_variance, modulation, ratio_q12, labels)
    block, ok, _ = code.decode_float(llrs, params)
    return block[: descriptor.payload_bits], ok


def decode_transmission(case, stream, burst):
    """Decode one transmitted burst of a case from its quantized stream; returns (payload, CRC ok)."""
    select = stream["carrier"] == burst["carrier"]
    ticks = stream["tick"][select]
    samples = stream["i"][select] + 1j * stream["q"][select]
    sample = spec.sample_ticks(burst["rate"])
    first = np.searchsorted(ticks, burst["first_symbol_tick"] - 200 * sample)
    position = (burst["first_symbol_tick"] - ticks[first]) / sample
    symbols = receive(samples[first:], position, len(burst["symbols"]), burst["amplitude"], burst["frequency"],
                      burst["phase"])
    descriptor = burst["descriptor"]
    indices = data_positions(case.uw_lengths[descriptor.uw_index], descriptor.data_symbols, descriptor.pilot_pitch,
                             descriptor.pilot_length)
    noise = (case.settings["noise_rms"] / burst["amplitude"]) ** 2
    return decode_burst(symbols[indices], descriptor, burst["modulation"], noise,
                        case.apsk_ratio[descriptor.rate_index], case.apsk_labels[descriptor.rate_index])
