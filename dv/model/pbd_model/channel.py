"""Pulse shaping and impairments of one carrier at 2 samples a symbol."""

import math

import numpy as np

ROLL_OFF = 0.25
PULSE_HALF_SPAN = 24


def rrc(t, beta=ROLL_OFF):
    """Root-raised cosine impulse response at t symbols, peak 1 + beta(4/pi - 1)."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    centre = np.isclose(t, 0.0)
    edge = np.isclose(np.abs(t), 1 / (4 * beta))
    other = ~(centre | edge)
    out[centre] = 1 + beta * (4 / math.pi - 1)
    out[edge] = (beta / math.sqrt(2)) * (
        (1 + 2 / math.pi) * math.sin(math.pi / (4 * beta))
        + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta))
    )
    x = t[other]
    numerator = np.sin(math.pi * x * (1 - beta)) + 4 * beta * x * np.cos(math.pi * x * (1 + beta))
    denominator = math.pi * x * (1 - (4 * beta * x) ** 2)
    out[other] = numerator / denominator
    return out


def pulse_norm():
    """Scale that gives the pulse unit energy over samples half a symbol apart."""
    taps = rrc(np.arange(-2 * PULSE_HALF_SPAN, 2 * PULSE_HALF_SPAN + 1) / 2)
    return 1 / math.sqrt(np.sum(taps**2))


def shape(symbols, first_symbol_sample, sample_count):
    """Sample n of a burst whose symbol 0 is centred at fractional sample first_symbol_sample."""
    norm = pulse_norm()
    samples = np.arange(sample_count, dtype=float)
    out = np.zeros(sample_count, dtype=complex)
    nearest = np.floor((samples - first_symbol_sample) / 2).astype(int)
    for offset in range(-PULSE_HALF_SPAN, PULSE_HALF_SPAN + 1):
        index = nearest + offset
        valid = (index >= 0) & (index < len(symbols))
        position = (samples[valid] - first_symbol_sample) / 2 - index[valid]
        out[valid] += symbols[index[valid]] * rrc(position) * norm
    return out


def impair(signal, first_symbol_sample, amplitude, frequency, phase):
    """Scale, then rotate by frequency (cycles a symbol) and phase from the first UW symbol."""
    samples = np.arange(len(signal), dtype=float)
    rotation = np.exp(1j * (2 * math.pi * frequency * (samples - first_symbol_sample) / 2 + phase))
    return amplitude * signal * rotation


def awgn(rng, count, noise_rms):
    """Complex noise of total variance noise_rms**2 a sample."""
    scale = noise_rms / math.sqrt(2)
    return scale * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def quantize(samples, full_scale=2047):
    real = np.clip(np.round(samples.real), -full_scale - 1, full_scale).astype(int)
    imag = np.clip(np.round(samples.imag), -full_scale - 1, full_scale).astype(int)
    return real, imag

