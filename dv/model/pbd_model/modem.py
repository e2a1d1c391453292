"""Symbol maps, unique words and burst layout."""

import math

import numpy as np

from . import spec

GRAY8 = [0, 1, 3, 2, 7, 6, 4, 5]
PILOT_SYMBOL = (1 + 1j) / math.sqrt(2)

# Default 16APSK ring ratios per rate index, unsigned Q4.12
APSK_RATIO_DEFAULT = [
    round(gamma * 4096)
    for gamma in [3.15, 3.15, 3.15, 3.15, 3.15, 3.15, 3.15, 2.85, 2.75, 2.70, 2.60, 2.57, 2.57, 2.57, 2.57, 2.57]
]

# Labels of the points in index order: inner ring p = 0..3, outer ring p = 4..15
_POINT_LABELS = [
    0b1100, 0b1110, 0b1111, 0b1101,
    0b0100, 0b0000, 0b1000, 0b1010, 0b0010, 0b0110,
    0b0111, 0b0011, 0b1011, 0b1001, 0b0001, 0b0101,
]


def default_apsk_labels():
    """Point index p of every 4-bit value v, adjacent points one bit apart."""
    labels = [0] * 16
    for point, label in enumerate(_POINT_LABELS):
        labels[label] = point
    return labels


def labels_word(labels):
    """Pack a label table into 64 bits, entry v at bits 4v+3:4v."""
    return sum(point << (4 * value) for value, point in enumerate(labels))


def qpsk_points(bits):
    bits = np.asarray(bits).reshape(-1, 2)
    return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / math.sqrt(2)


def psk8_points(bits):
    bits = np.asarray(bits).reshape(-1, 3)
    value = 4 * bits[:, 0] + 2 * bits[:, 1] + bits[:, 2]
    point = np.array(GRAY8)[value]
    return np.exp(1j * math.pi / 4 * point)


def apsk16_constellation(ratio_q12):
    """Sixteen points in index order for a Q4.12 ring ratio."""
    gamma = ratio_q12 / 4096
    inner = math.sqrt(16 / (4 + 12 * gamma * gamma))
    outer = gamma * inner
    points = [inner * np.exp(1j * (math.pi / 4 + p * math.pi / 2)) for p in range(4)]
    points += [outer * np.exp(1j * (math.pi / 12 + p * math.pi / 6)) for p in range(12)]
    return np.array(points)


def apsk16_points(bits, ratio_q12, labels):
    bits = np.asarray(bits).reshape(-1, 4)
    value = 8 * bits[:, 0] + 4 * bits[:, 1] + 2 * bits[:, 2] + bits[:, 3]
    point = np.array(labels)[value]
    return apsk16_constellation(ratio_q12)[point]


def map_bits(bits, modulation, ratio_q12=None, labels=None):
    if modulation == "QPSK":
        return qpsk_points(bits)
    if modulation == "8PSK":
        return psk8_points(bits)
    if modulation == "16APSK":
        return apsk16_points(bits, ratio_q12, labels)
    raise ValueError(modulation)


def constellation(modulation, ratio_q12=None, labels=None):
    """Every point with its bit vector, for the max-log demapper."""
    bits_per_symbol = spec.BITS_PER_SYMBOL[modulation]
    values = np.arange(1 << bits_per_symbol)
    bits = (values[:, None] >> np.arange(bits_per_symbol - 1, -1, -1)) & 1
    return map_bits(bits.ravel(), modulation, ratio_q12, labels), bits


def demap_maxlog(symbols, noise_variance, modulation, ratio_q12=None, labels=None):
    """Max-log LLRs, positive for bit 0, in transmitted bit order."""
    points, bits = constellation(modulation, ratio_q12, labels)
    distance = np.abs(symbols[:, None] - points[None, :]) ** 2 / noise_variance
    llrs = []
    for bit in range(bits.shape[1]):
        zero = np.min(np.where(bits[:, bit] == 0, distance, np.inf), axis=1)
        one = np.min(np.where(bits[:, bit] == 1, distance, np.inf), axis=1)
        llrs.append(one - zero)
    return np.stack(llrs, axis=1).ravel()


def uw_table(rng, lengths):
    """Random unique words: a list of 2-bit symbol values per entry."""
    return [list(rng.integers(0, 4, length)) for length in lengths]


def uw_points(values):
    values = np.asarray(values)
    return ((1 - 2 * (values & 1)) + 1j * (1 - 2 * (values >> 1))) / math.sqrt(2)


def uw_words(values):
    """Pack an entry into 32-bit words, symbol n at bits 2n+1:2n of the entry."""
    words = [0] * (2 * spec.UW_MAX_SYMBOLS // 32)
    for index, value in enumerate(values):
        words[index // 16] |= int(value) << (2 * (index % 16))
    return words


def pilot_blocks(data_symbols, pilot_pitch):
    return -(-data_symbols // pilot_pitch)


def total_symbols(uw_length, data_symbols, pilot_pitch, pilot_length):
    return uw_length + data_symbols + pilot_blocks(data_symbols, pilot_pitch) * pilot_length


def assemble(uw, data, pilot_pitch, pilot_length):
    """Burst symbols in order: UW, then pilot periods each closed by a pilot block."""
    pieces = [uw]
    for first in range(0, len(data), pilot_pitch):
        pieces.append(data[first : first + pilot_pitch])
        pieces.append(np.full(pilot_length, PILOT_SYMBOL))
    return np.concatenate(pieces)


def relabel_apsk(labels, bit_order, invert=0):
    """Label table whose bit pattern v maps where the pattern with reordered, inverted bits did.

    Bit i of the new pattern (bit 3 first) takes bit bit_order[i] of the old one, then invert is
    XORed in. Reordering and inverting bits keeps every Hamming distance, so a Gray table stays
    Gray.
    """
    assert sorted(bit_order) == [0, 1, 2, 3]
    relabelled = [0] * 16
    for value in range(16):
        old = 0
        for position, source in enumerate(bit_order):
            old |= ((value >> (3 - position)) & 1) << (3 - source)
        relabelled[value] = labels[old ^ invert]
    return relabelled
