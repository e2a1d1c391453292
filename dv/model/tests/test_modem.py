import math

import numpy as np
import pytest

from pbd_model import modem


def all_bits(width):
    values = np.arange(1 << width)
    return ((values[:, None] >> np.arange(width - 1, -1, -1)) & 1).ravel()


@pytest.mark.parametrize("modulation, width", [("QPSK", 2), ("8PSK", 3), ("16APSK", 4)])
def test_unit_energy(modulation, width):
    points = modem.map_bits(all_bits(width), modulation, modem.APSK_RATIO_DEFAULT[7], modem.default_apsk_labels())
    assert len(set(np.round(points, 9))) == 1 << width
    assert np.mean(np.abs(points) ** 2) == pytest.approx(1.0, abs=1e-9)


def test_qpsk_as_nr():
    assert modem.qpsk_points([0, 1])[0] == pytest.approx((1 - 1j) / math.sqrt(2))


def test_8psk_neighbours_differ_in_one_bit():
    order = np.argsort(modem.GRAY8)
    for index in range(8):
        first, second = order[index], order[(index + 1) % 8]
        assert bin(first ^ second).count("1") == 1


def test_16apsk_rings_and_labels():
    ratio = round(2.85 * 4096)
    points = modem.apsk16_constellation(ratio)
    assert abs(points[4]) / abs(points[0]) == pytest.approx(ratio / 4096)
    assert sorted(modem.default_apsk_labels()) == list(range(16))
    word = modem.labels_word(modem.default_apsk_labels())
    assert [(word >> (4 * value)) & 15 for value in range(16)] == modem.default_apsk_labels()


@pytest.mark.parametrize("modulation, width", [("QPSK", 2), ("8PSK", 3), ("16APSK", 4)])
def test_demapper_signs(modulation, width):
    bits = all_bits(width)
    points = modem.map_bits(bits, modulation, modem.APSK_RATIO_DEFAULT[7], modem.default_apsk_labels())
    llrs = modem.demap_maxlog(points, 0.1, modulation, modem.APSK_RATIO_DEFAULT[7], modem.default_apsk_labels())
    assert np.array_equal(llrs < 0, bits == 1)


def test_uw_words_and_layout():
    values = [3, 0, 1, 2] * 8
    words = modem.uw_words(values)
    assert words[0] & 0xFF == 0b10_01_00_11
    uw = modem.uw_points(values)
    symbols = modem.assemble(uw, np.zeros(10), 4, 2)
    assert len(symbols) == modem.total_symbols(32, 10, 4, 2) == 32 + 10 + 3 * 2
    assert symbols[32 + 4] == modem.PILOT_SYMBOL
