#!/usr/bin/env python3
# Burst generator and bit-true detector reference

import numpy as np

S0 = 76
LAG_MAX = 64
NUM_LAGS = 129
SEGMENT = 8
WORD_SAMPLES = 4
SLOT_WORDS = 128
METRIC_W = 26


def rrc(t, beta=0.25):
    """Root-raised cosine pulse, t in symbols, unit energy over one symbol period."""
    t = np.asarray(t, float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    sing = np.abs(np.abs(t) - 1 / (4 * beta)) < 1e-9
    rest = ~(zero | sing)
    out[zero] = 1 - beta + 4 * beta / np.pi
    out[sing] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    x = t[rest]
    out[rest] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) / (
        np.pi * x * (1 - (4 * beta * x) ** 2))
    return out


def uw_points(bits, length):
    s = np.array([(bits >> (2 * n)) & 3 for n in range(length)])
    return ((1 - 2 * (s & 1)) + 1j * (1 - 2 * (s >> 1))) / np.sqrt(2), s


def apsk16_points(count, rng, gamma=2.85):
    """Random 4+12 APSK symbols of unit average energy."""
    inner = np.sqrt(16 / (4 + 12 * gamma ** 2))
    index = rng.integers(0, 16, count)
    ring = np.where(index < 4, inner, gamma * inner)
    angle = np.where(index < 4, np.pi / 4 + index * np.pi / 2, np.pi / 12 + (index - 4) * np.pi / 6)
    return ring * np.exp(1j * angle)


def shaped(samples, positions, symbols, span):
    """Sum of root-raised cosine pulses at the given sample positions."""
    s = np.arange(samples)
    offset = (s[:, None] - positions[None, :]) / 2.0
    pulse = np.where(np.abs(offset) <= span, rrc(offset), 0.0) / np.sqrt(2)
    return pulse @ symbols


def make_slot(rng, uw_bits, uw_length, esn0_db, present, start=None, freq=None, phase=None,
              scale=424.0, samples=SLOT_WORDS * WORD_SAMPLES, span=10, apsk=False, tail=None,
              head=None, length=None):
    """Return int I and Q arrays of one slot, and the impairments used.

    The noise has unit variance per complex sample before scaling, so a carrier keeps its
    noise floor when only the signal level changes. A tail (gap in symbols, Es/N0 in dB) adds
    the 16APSK data of a previous burst whose last symbol lies that many symbols before S0.
    A head (first sample, Es/N0 in dB) adds the next burst of the carrier, its UW then 16APSK
    data, from that sample on. A length in symbols ends the burst's data early.
    """
    noise = (rng.standard_normal(samples) + 1j * rng.standard_normal(samples)) * np.sqrt(0.5)
    wave = np.zeros(samples, complex)
    info = {}
    previous = np.zeros(samples, complex)
    if tail is not None:
        gap, tail_db = tail
        count = int(np.ceil((S0 - 2 * gap) / 2)) + span + 1
        if count > 0:
            positions = S0 - 2 * gap - 2 * np.arange(count)[::-1]
            previous += shaped(samples, positions, apsk16_points(count, rng), span) * np.sqrt(10 ** (tail_db / 10))
    if head is not None:
        first, head_db = head
        uw, _ = uw_points(uw_bits, uw_length)
        count = max(0, int(np.ceil((samples - first) / 2)) + span)
        symbols = np.concatenate([uw, apsk16_points(max(0, count - len(uw)), rng)])[:count]
        head_phase = np.exp(1j * rng.uniform(-np.pi, np.pi))
        previous += (shaped(samples, first + 2 * np.arange(count), symbols, span)
                     * np.sqrt(10 ** (head_db / 10)) * head_phase)
    if present:
        uw, _ = uw_points(uw_bits, uw_length)
        data_count = (samples // 2) + span if length is None else max(0, length - uw_length)
        if apsk:
            data = apsk16_points(data_count, rng)
        else:
            data = ((1 - 2 * rng.integers(0, 2, data_count)) + 1j * (1 - 2 * rng.integers(0, 2, data_count))) / np.sqrt(2)
        symbols = np.concatenate([uw, data])
        start = rng.uniform(-LAG_MAX, LAG_MAX) if start is None else start
        freq = rng.uniform(-0.02, 0.02) if freq is None else freq
        phase = rng.uniform(-np.pi, np.pi) if phase is None else phase
        t0 = S0 + start
        s = np.arange(samples)
        positions = t0 + 2 * np.arange(len(symbols))
        keep = positions < samples + 2 * span
        positions = positions[keep]
        symbols = symbols[keep]
        offset = (s[:, None] - positions[None, :]) / 2.0
        pulse = np.where(np.abs(offset) <= span, rrc(offset), 0.0) / np.sqrt(2)
        wave = pulse @ symbols
        wave *= np.sqrt(10 ** (esn0_db / 10)) * np.exp(1j * (2 * np.pi * freq * (s - t0) / 2 + phase))
        info = {"start": start, "freq": freq, "phase": phase}
    x = (wave + previous + noise) * scale
    xi = np.clip(np.round(x.real), -2048, 2047).astype(np.int64)
    xq = np.clip(np.round(x.imag), -2048, 2047).astype(np.int64)
    info["scale"] = scale
    return xi, xq, info


RECIP_INDEX_W = 7
RECIP = [((1 << (16 + RECIP_INDEX_W)) + ((1 << RECIP_INDEX_W) + m) // 2) // ((1 << RECIP_INDEX_W) + m)
         for m in range(1 << RECIP_INDEX_W)]

POWER_DROP = 8
ENERGY_DROP = 2
LOG_FRACTION = 8
LOG_OFFSET = 48 << LOG_FRACTION
NORMAL_LEAD = 30
DN_W = 19
FIRST_THRESHOLD = 0x004D
GUARD_THRESHOLD = 0x0040


def reciprocal(value, width=METRIC_W):
    lead = value.bit_length() - 1 if value > 0 else 0
    shifted = (value << (width - 1 - lead)) & ((1 << width) - 1)
    index = (shifted >> (width - 1 - RECIP_INDEX_W)) & ((1 << RECIP_INDEX_W) - 1)
    return RECIP[index], lead


def log2_fixed(value):
    """Leading-one position and the next eight bits, as one fixed-point number."""
    if value <= 0:
        return 0
    lead = value.bit_length() - 1
    if lead >= LOG_FRACTION:
        fraction = (value >> (lead - LOG_FRACTION)) & ((1 << LOG_FRACTION) - 1)
    else:
        fraction = (value << (LOG_FRACTION - lead)) & ((1 << LOG_FRACTION) - 1)
    return (lead << LOG_FRACTION) + fraction


def saturate(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


class Detector:
    """Bit-true model of the detector, written from the unit specification."""

    def __init__(self, threshold, noise_shift):
        self.threshold = threshold
        self.noise_shift = noise_shift
        self.noise = {}

    def lag_terms(self, xi, xq, uw_bits, uw_length):
        """Differential sums and segment energy products of every lag."""
        used = min(max((uw_length // SEGMENT) * SEGMENT, 2 * SEGMENT), 128)
        fi = np.zeros_like(xi)
        fq = np.zeros_like(xq)
        fi[1:-1] = xi[:-2] + 2 * xi[1:-1] + xi[2:]
        fq[1:-1] = xq[:-2] + 2 * xq[1:-1] + xq[2:]
        _, s = uw_points(uw_bits, used)
        j = np.arange(NUM_LAGS)[:, None]
        n = np.arange(used)[None, :]
        idx = S0 - LAG_MAX + j + 2 * n
        vi = fi[idx]
        vq = fq[idx]
        # Conjugate symbol as a quarter turn: 0 -> 1, 1 -> -j, 2 -> j, 3 -> -1
        q = np.array([0, 3, 1, 2])[s][None, :]
        ri = np.select([q == 0, q == 1, q == 2, q == 3], [vi, -vq, -vi, vq])
        rq = np.select([q == 0, q == 1, q == 2, q == 3], [vq, vi, -vq, -vi])
        k = used // SEGMENT
        si = ri.reshape(NUM_LAGS, k, SEGMENT).sum(axis=2) >> 3
        sq = rq.reshape(NUM_LAGS, k, SEGMENT).sum(axis=2) >> 3
        di = ((si[:, 1:] * si[:, :-1] + sq[:, 1:] * sq[:, :-1]) >> 8).sum(axis=1)
        dq = ((sq[:, 1:] * si[:, :-1] - si[:, 1:] * sq[:, :-1]) >> 8).sum(axis=1)
        power = (vi * vi + vq * vq) >> POWER_DROP
        energy = power.reshape(NUM_LAGS, k, SEGMENT).sum(axis=2) >> ENERGY_DROP
        pairs = (energy[:, 1:] * energy[:, :-1]).sum(axis=1)
        return di, dq, pairs, k

    def lag_metrics(self, xi, xq, uw_bits, uw_length):
        """Peak search metric: twice the log of |D| less the log of the pair energy."""
        di, dq, pairs, _ = self.lag_terms(xi, xq, uw_bits, uw_length)
        a = np.abs(di)
        b = np.abs(dq)
        big = np.maximum(a, b)
        small = np.minimum(a, b)
        magnitude = big + (small >> 2) + (small >> 3)
        metric = np.array([0 if int(m) == 0 else 2 * log2_fixed(int(m)) - log2_fixed(int(p)) + LOG_OFFSET
                           for m, p in zip(magnitude, pairs)])
        return metric, di, dq, pairs, magnitude

    def run(self, xi, xq, uw_bits, uw_length, carrier):
        metric, di, dq, pairs, magnitude = self.lag_metrics(xi, xq, uw_bits, uw_length)
        index = int(np.argmax(metric))

        # Carrier estimate from the mean magnitude of windows without a detection
        total = int(np.sum(magnitude >> 2))
        mean = (total >> 5) & ((1 << METRIC_W) - 1)
        known = carrier in self.noise
        if known:
            old = self.noise[carrier]
            use = old
            new = (old + ((mean - old) >> self.noise_shift)) & ((1 << METRIC_W) - 1)
        else:
            use = new = mean
        raw_pass = (int(magnitude[index]) << 8) > use * self.threshold and use != 0
        d_i, d_q, p = int(di[index]), int(dq[index]), int(pairs[index])

        # Normalise the pair energy to 31 or 32 bits, and the sums by half the shift
        lead = p.bit_length() - 1 if p > 0 else 0
        half = (lead - NORMAL_LEAD) >> 1
        if half >= 0:
            pn, dni, dnq = p >> (2 * half), d_i >> half, d_q >> half
        else:
            pn, dni, dnq = p << (-2 * half), d_i << (-half), d_q << (-half)
        dni = saturate(dni, DN_W)
        dnq = saturate(dnq, DN_W)
        top = pn >> 8
        power = dni * dni + dnq * dnq
        limit = (GUARD_THRESHOLD if known else FIRST_THRESHOLD) * top
        accept = (power << 2) > limit and top != 0 and (raw_pass or not known)
        if not accept:
            self.noise[carrier] = new

        # Ratio that the threshold applies to, 4 |D|^2 / pairs, in Q8.8
        mantissa, exponent = reciprocal(top, 24)
        ratio = min(((power >> 8) * mantissa) >> (exponent + 6), 0xFFFF) if top != 0 else 0
        return {"accept": bool(accept), "lag": index - LAG_MAX, "metric": ratio, "noise": min(use, 0xFFFF),
                "ratio": power / (64 * top) if top else 0.0}


def pack_words(xi, xq):
    words = []
    for w in range(len(xi) // WORD_SAMPLES):
        value = 0
        for j in range(WORD_SAMPLES):
            s = w * WORD_SAMPLES + j
            sample = ((int(xq[s]) & 0xFFF) << 12) | (int(xi[s]) & 0xFFF)
            value |= sample << (24 * j)
        words.append(value)
    return words
