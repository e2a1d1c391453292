# Reference model of the symbol datapath and tracking

import math

import numpy as np

PI = 3.141592653589793
SYMBOL_ONE = 4096
TIMING_DELAY_PERIODS = 2
TIMING_SPAN = 30
GARDNER_SHIFT = 10
REFINE_MEAN_SHIFT = 16
REFINE_ORDER = {0: (4, 32768, 16384), 1: (8, 0, 8192), 2: (12, 32768, 5461)}
REFINE_MINIMUM = 16
DD_DELAY = 32
SMOOTH_NORM_BITS = 23
SMOOTH_RECIPROCAL_SHIFT = 47
SMOOTH_PHASE_SHIFT = 23
SMOOTH_SLOPE_SHIFT = 15
SMOOTH_FRACTION = 8
SMOOTH_LIMIT = 1 << 31
DD_SHIFT = 8
OFFSET_LIMIT = 65536
MF_TAPS = 17
HISTORY = 12
TAIL = 12

# Build the quarter-wave cosine table
QUARTER = np.array([math.floor(16384.0 * math.cos(2.0 * PI * k / 1024.0) + 0.5) for k in range(257)],
                   dtype=np.int64)


def cos_sin(index):
    index = np.asarray(index, dtype=np.int64) & 1023
    quadrant = index >> 8
    r = index & 255
    a = QUARTER[r]
    b = QUARTER[256 - r]
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [a, -b, -a], b)
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [b, a, -b], -a)
    return c, s


def rotate(xi, xq, theta24):
    # Derotate by theta (2^-24 cycles), rounding to the nearest table entry
    index = ((np.asarray(theta24, dtype=np.int64) + 8192) >> 14) & 1023
    c, s = cos_sin(index)
    ri = (xi * c + xq * s + 8192) >> 14
    rq = (xq * c - xi * s + 8192) >> 14
    return ri, rq


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return np.clip(value, -top - 1, top)


def wrap(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >= (1 << (bits - 1)) else value


def layout(uw_length, pilot_pitch, pilot_length, data_symbols):
    """Return the symbol kinds (0 UW, 1 data, 2 pilot) and the segments."""
    kinds = [0] * uw_length
    segments = [dict(first=0, last=uw_length - 1, pilot_first=None)]
    remaining = data_symbols
    while remaining > 0:
        data = min(pilot_pitch, remaining)
        remaining -= data
        first = len(kinds)
        kinds += [1] * data
        pilot_first = len(kinds)
        kinds += [2] * pilot_length
        segments.append(dict(first=first, last=len(kinds) - 1, pilot_first=pilot_first))
    return np.array(kinds), segments


# Cubic Farrow coefficients in 1/64, rows mu^3, mu^2 and mu, columns y(-1) to y(2). They are
# fitted to the raised-cosine spectrum at two samples per symbol with unity gain at DC, because
# cubic Lagrange interpolation at that rate leaves a -29 dB error floor at mu = 0.5.
FARROW = ((-14, 41, -42, 15), (43, -84, 40, 1), (-29, -21, 65, -15))
FARROW_SHIFT = 6


def farrow(y_m1, y0, y1, y2, mu):
    a3, a2, a1 = (c[0] * y_m1 + c[1] * y0 + c[2] * y1 + c[3] * y2 for c in FARROW)
    v = (a3 * mu) >> 8
    v = ((a2 + v) * mu) >> 8
    v = ((a1 + v) * mu) >> 8
    return y0 + (v >> FARROW_SHIFT)


def matched_filter(samples_i, samples_q, burst, taps):
    count = len(samples_i)
    s = np.arange(count, dtype=np.int64)
    theta = ((burst["phase"] << 8) + burst["frequency"] * (s - burst["start_sample"])) & 0xFFFFFF
    xi, xq = rotate(samples_i.astype(np.int64), samples_q.astype(np.int64), theta)
    yi = np.zeros(count, dtype=np.int64)
    yq = np.zeros(count, dtype=np.int64)
    for k in range(-8, 9):
        h = int(taps[abs(k)])
        lo, hi = max(0, -k), min(count, count - k)
        yi[lo:hi] += h * xi[lo + k:hi + k]
        yq[lo:hi] += h * xq[lo + k:hi + k]
    return sat(yi >> 15, 16), sat(yq >> 15, 16)


def timing_delay(pilot_pitch, pilot_length):
    """Segments from the one that measures a timing step to the one that takes it.

    The step applies at the first segment that starts at least TIMING_SPAN symbols after the
    measuring segment ends, which for the equal periods after the UW is a fixed count."""
    period = pilot_pitch + pilot_length
    return 1 + max(1, -(-TIMING_SPAN // period))


def datapath(samples_i, samples_q, burst, taps, gardner_gain, offsets=None):
    """Symbols with half samples before tracking, and the timing steps.

    A list passed as offsets receives the timing offset O of every segment."""
    kinds, segments = layout(burst["uw_length"], burst["pilot_pitch"], burst["pilot_length"],
                             burst["data_symbols"])
    yi, yq = matched_filter(samples_i, samples_q, burst, taps)
    gain = burst["gain"]
    base = (burst["start_sample"] << 16) + (burst["timing_fraction"] << 8)
    total = len(kinds)
    out = np.zeros((total, 4), dtype=np.int64)
    steps = {}
    offset = 0
    delay = timing_delay(burst["pilot_pitch"], burst["pilot_length"])
    for g, seg in enumerate(segments):
        if g >= delay:
            offset = int(np.clip(offset + steps[g], -OFFSET_LIMIT, OFFSET_LIMIT - 1))
        if offsets is not None:
            offsets.append(offset)
        for n in range(seg["first"], seg["last"] + 1):
            position = base + (n << 17) + offset
            m = position >> 16
            mu = (position >> 8) & 255
            for col, centre in ((0, m), (2, m - 1)):
                vi = farrow(yi[centre - 1], yi[centre], yi[centre + 1], yi[centre + 2], mu)
                vq = farrow(yq[centre - 1], yq[centre], yq[centre + 1], yq[centre + 2], mu)
                out[n, col] = sat((vi * gain) >> 8, 16)
                out[n, col + 1] = sat((vq * gain) >> 8, 16)
        # Gardner error over the pairs inside the segment
        total_error = 0
        for n in range(seg["first"] + 1, seg["last"] + 1):
            e = ((out[n, 0] - out[n - 1, 0]) * out[n, 2] + (out[n, 1] - out[n - 1, 1]) * out[n, 3]) >> 12
            total_error += int(e)
        step = int(sat(-((total_error * gardner_gain) >> GARDNER_SHIFT), 16))
        steps[g + delay] = step
    return kinds, segments, out


def uw_reference(uw_bits, n):
    bits = (uw_bits >> (2 * n)) & 3
    return 1 - 2 * (bits & 1), 1 - 2 * ((bits >> 1) & 1)


CORDIC_ANGLES = [math.floor(math.atan(1.0 / (1 << i)) / (2.0 * PI) * 1048576.0 + 0.5) for i in range(16)]


def cordic_phase(re, im):
    """Phase in 2^-16 cycles by a 16-step vectoring CORDIC with 2^-20 angle steps."""
    x, y, z = (re, im, 0) if re >= 0 else (-re, -im, 1 << 19)
    for i, angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
    return (((z + 8) & 0xFFFFF) >> 4) & 0xFFFF


def measure(symbols, first, last, refs):
    re = 0
    im = 0
    for n in range(first, last + 1):
        a, b = refs(n)
        si, sq = int(symbols[n, 0]), int(symbols[n, 1])
        re += si * a + sq * b
        im += sq * a - si * b
    return cordic_phase(re, im)


def refine_reciprocal(count):
    return 0 if count < REFINE_MINIMUM else ((1 << 25) + count) // (2 * count)


def refinement(dp, kinds, n, theta, modulation):
    """Mean folded angle error of the data symbols rotated by theta, in 2^-24 cycles."""
    order, offset, order_gain = REFINE_ORDER[modulation]
    ri, rq = rotate(dp[n, 0], dp[n, 1], theta)
    total = 0
    count = 0
    for k in range(len(n)):
        if kinds[n[k]] == 1:
            total += wrap(order * cordic_phase(int(ri[k]), int(rq[k])) - offset, 16)
            count += 1
    mean = wrap((total * refine_reciprocal(count)) >> REFINE_MEAN_SHIFT, 24)
    return (mean * order_gain) >> 16


def normalize(value, shift):
    return value >> shift if shift >= 0 else value << -shift


class Smoother:
    """Weighted least-squares line through the UW and the pilot blocks, one block at a time.

    The line is kept as its phase (2^-32 cycles) at the centre of the last block taken in and its
    slope (2^-32 cycles a half symbol). The sums W, X, Q and D = W*Q - X^2 are taken about the
    same centre and depend on the layout alone, and so do the gains."""

    def __init__(self, uw_phase, uw_length, uw_centre):
        self.phase = uw_phase << (8 + SMOOTH_FRACTION)
        self.slope = 0
        self.centre = uw_centre
        self.weight = uw_length
        self.first = 0
        self.second = 0
        self.determinant = 0

    def gains(self, weight, distance):
        """Move the sums to the new block, add it and return its phase and slope gains."""
        first = self.first - self.weight * distance
        second = self.second - 2 * distance * self.first + self.weight * distance * distance
        determinant = self.determinant + weight * second
        shift = determinant.bit_length() - SMOOTH_NORM_BITS
        reciprocal = (1 << SMOOTH_RECIPROCAL_SHIFT) // normalize(determinant, shift)
        phase_gain = (normalize(weight * second, shift) * reciprocal + (1 << (SMOOTH_PHASE_SHIFT - 1))) >> \
            SMOOTH_PHASE_SHIFT
        slope_gain = (normalize(-weight * first, shift) * reciprocal + (1 << (SMOOTH_SLOPE_SHIFT - 1))) >> \
            SMOOTH_SLOPE_SHIFT
        self.weight += weight
        self.first = first
        self.second = second
        self.determinant = determinant
        return phase_gain, slope_gain

    def add(self, measured, weight, centre):
        distance = centre - self.centre
        phase_gain, slope_gain = self.gains(weight, distance)
        predicted = (self.phase + self.slope * distance) & 0xFFFFFFFF
        error = wrap((measured << 8) - (predicted >> SMOOTH_FRACTION), 24)
        self.phase = (predicted + ((error * phase_gain + (1 << 15)) >> 16)) & 0xFFFFFFFF
        slope = self.slope + ((error * slope_gain + (1 << 23)) >> 24)
        self.slope = min(max(slope, -SMOOTH_LIMIT), SMOOTH_LIMIT - 1)
        self.centre = centre

    def theta(self, n):
        """Rotation of the symbols n of one segment, stepped from its first symbol as the readout does."""
        first = int(n[0])
        start = ((self.phase + self.slope * (2 * first - self.centre)) >> SMOOTH_FRACTION) & 0xFFFFFF
        step = ((2 * self.slope) >> SMOOTH_FRACTION) & 0xFFFFFF
        return (start + (n - first) * step) & 0xFFFFFF


def tracking(dp, kinds, segments, burst, uw_bits):
    """Pilot tracking: period g is rotated along the smoother's line through block g + 1."""
    total = len(kinds)
    out = np.zeros((total, 2), dtype=np.int64)
    pl = burst["pilot_length"]
    last = len(segments) - 1
    uw = segments[0]
    uw_phase = measure(dp, uw["first"], uw["last"], lambda k: uw_reference(uw_bits, k))
    line = Smoother(uw_phase, burst["uw_length"], burst["uw_length"] - 1)
    absorbed = 0
    for g, seg in enumerate(segments):
        n = np.arange(seg["first"], seg["last"] + 1, dtype=np.int64)
        if g == 0:
            theta = np.full(len(n), uw_phase << 8, dtype=np.int64)
        else:
            # Take in the blocks up to the next one, the last period having none
            while absorbed < min(g + 1, last):
                absorbed += 1
                closing = segments[absorbed]
                line.add(measure(dp, closing["pilot_first"], closing["last"], lambda k: (1, 1)), pl,
                         2 * closing["pilot_first"] + pl - 1)
            theta = line.theta(n)
            theta = (theta + refinement(dp, kinds, n, theta, burst.get("modulation", 0))) & 0xFFFFFF
        ri, rq = rotate(dp[n, 0], dp[n, 1], theta)
        out[n, 0] = sat(ri, 16)
        out[n, 1] = sat(rq, 16)
    return out


def decision_directed(tr, kinds, segments, gain):
    """16APSK phase refinement: angle decisions on the 12 directions shared by both rings."""
    out = tr.copy()
    for seg in segments[1:]:
        acc = 0
        updates = []
        for q, n in enumerate(range(seg["first"], seg["last"] + 1)):
            if q >= DD_DELAY:
                acc = (acc + updates[q - DD_DELAY]) & 0xFFFFFF
            ri, rq = rotate(np.int64(tr[n, 0]), np.int64(tr[n, 1]), acc)
            out[n, 0] = sat(ri, 16)
            out[n, 1] = sat(rq, 16)
            update = 0
            if kinds[n] == 1:
                error = wrap(12 * cordic_phase(int(out[n, 0]), int(out[n, 1])) - 32768, 16)
                update = (error * gain) >> DD_SHIFT
            updates.append(update)
    return out


def rrc(t, beta):
    """Root-raised cosine pulse, t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    for i, x in enumerate(t.flat):
        if abs(x) < 1e-9:
            v = 1.0 - beta + 4.0 * beta / math.pi
        elif abs(abs(x) - 1.0 / (4.0 * beta)) < 1e-9:
            v = beta / math.sqrt(2.0) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * beta)) +
                                         (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
        else:
            v = (math.sin(math.pi * x * (1 - beta)) + 4 * beta * x * math.cos(math.pi * x * (1 + beta))) / \
                (math.pi * x * (1 - (4 * beta * x) ** 2))
        out.flat[i] = v
    return out


def shape_burst(symbols, start_sample, tau, sample_count, amplitude, freq_sample, phase0, esn0_db, rng):
    """12-bit I and Q samples of RRC-shaped symbols with a frequency, phase and AWGN applied."""
    s = np.arange(sample_count)
    t = (s - start_sample - tau) / 2.0
    signal = np.zeros(sample_count, dtype=complex)
    for n in range(len(symbols)):
        lo = max(0, int(start_sample + tau + 2 * n - 20))
        hi = min(sample_count, int(start_sample + tau + 2 * n + 21))
        signal[lo:hi] += symbols[n] * rrc(t[lo:hi] - n, 0.25)
    signal *= amplitude * np.exp(1j * (2 * math.pi * freq_sample * (s - start_sample) + phase0))
    sigma2 = 2.0 * amplitude ** 2 / 10 ** (esn0_db / 10.0)
    noise = rng.normal(size=sample_count) + 1j * rng.normal(size=sample_count)
    signal += noise * math.sqrt(sigma2 / 2.0)
    samples_i = np.clip(np.round(signal.real), -2048, 2047).astype(np.int64)
    samples_q = np.clip(np.round(signal.imag), -2048, 2047).astype(np.int64)
    return samples_i, samples_q


def mf_taps(beta=0.25):
    h = rrc(np.arange(9) / 2.0, beta)
    return np.round(h / h[0] * 16384).astype(np.int64)
