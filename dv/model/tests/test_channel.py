import numpy as np
import pytest

from pbd_model import channel, modem, receiver


def test_pulse_is_nyquist_after_matched_filter():
    rng = np.random.default_rng(3)
    symbols = modem.qpsk_points(rng.integers(0, 2, 800))
    shaped = channel.shape(symbols, 60.25, 1000)
    recovered = receiver.matched_output(shaped, 60.25 + 2 * np.arange(400))
    assert np.max(np.abs(recovered[30:370] - symbols[30:370])) < 2e-3


@pytest.mark.parametrize("esn0_db", [0.0, 10.0])
def test_esn0_calibration(esn0_db):
    rng = np.random.default_rng(5)
    symbols = modem.qpsk_points(rng.integers(0, 2, 8000))
    amplitude = 10 ** (esn0_db / 20)
    noisy = amplitude * channel.shape(symbols, 50.0, 8100) + channel.awgn(rng, 8100, 1.0)
    recovered = receiver.matched_output(noisy, 50.0 + 2 * np.arange(4000)) / amplitude
    error = recovered[50:3950] - symbols[50:3950]
    measured = -10 * np.log10(np.mean(np.abs(error) ** 2))
    assert measured == pytest.approx(esn0_db, abs=0.15)


def test_frequency_and_phase_are_removed():
    rng = np.random.default_rng(9)
    symbols = modem.qpsk_points(rng.integers(0, 2, 600))
    signal = channel.impair(channel.shape(symbols, 40.5, 700), 40.5, 300.0, 0.02, 1.1)
    recovered = receiver.receive(signal, 40.5, 300, 300.0, 0.02, 1.1)
    assert np.max(np.abs(recovered[20:280] - symbols[20:280])) < 0.02
