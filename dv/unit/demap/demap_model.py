"""Fixed-point model of the demapper and Es/N0 estimator, written from the unit specification."""

import functools
import math
import re
from pathlib import Path

import numpy as np

SYMBOL_ONE = 4096
QPSK_AMPLITUDE = 2896
LLR_GAIN = 181
LLR_MAX = 31
ERROR_FLOOR = 512
DB_PER_OCTAVE = 49321
MASK34 = (1 << 34) - 1


def reciprocal(index):
    return round(2 ** 23 / (256 + index))


LOG2_FRACTION = [round(math.log2(1 + k / 256) * 65536) for k in range(256)]


def qpsk_correction_table():
    """True Es/N0 (Q8.8) against measured decision-directed Es/N0 in 1/16 dB steps."""
    true_db = np.linspace(-6, 40, 46001)
    n0 = 10 ** (-true_db / 10)
    sigma = np.sqrt(n0 / 2)
    amplitude = 1 / np.sqrt(2)
    ratio = amplitude / sigma
    erf = np.vectorize(math.erf)
    folded = sigma * np.sqrt(2 / np.pi) * np.exp(-ratio ** 2 / 2) + amplitude * erf(ratio / np.sqrt(2))
    signal = 2 * folded ** 2
    measured = 10 * np.log10(signal / (1 + n0 - signal))
    x = (np.arange(512) + 0.5) / 16
    table = np.interp(x, measured, true_db, left=true_db[0])
    table = np.where(x > measured[-1], x, table)
    return [int(round(v * 256)) for v in table]


QPSK_TABLE = qpsk_correction_table()


def apsk16_unit_points(ratio=11674):
    gamma = ratio / 4096
    inner = 4 / np.sqrt(4 + 12 * gamma ** 2)
    points = [inner * np.exp(1j * (np.pi / 4 + p * np.pi / 2)) for p in range(4)]
    points += [gamma * inner * np.exp(1j * (np.pi / 12 + p * np.pi / 6)) for p in range(12)]
    return np.array(points)


def simulated_table(points, seed=99, symbols=100_000):
    """Independent simulation of a decision-directed curve; it matches the design's to about 0.1 dB."""
    rng = np.random.default_rng(seed)
    grid = np.arange(-6.0, 40.05, 0.1)
    measured = []
    for true_db in grid:
        n0 = 10 ** (-true_db / 10)
        received = points[rng.integers(0, len(points), symbols)] + np.sqrt(n0 / 2) * (
            rng.normal(size=symbols) + 1j * rng.normal(size=symbols))
        distance = np.abs(received[:, None] - points[None, :]) ** 2
        decided = points[np.argmin(distance, axis=1)]
        corr = np.sqrt(2) * np.real(received * np.conj(decided)).sum()
        power = np.sum(np.abs(received) ** 2)
        energy = np.sum(np.abs(decided) ** 2)
        measured.append(10 * np.log10(corr ** 2 / (2 * energy * power - corr ** 2)))
    measured = np.maximum.accumulate(np.array(measured))
    x = (np.arange(512) + 0.5) / 16
    table = np.where(x > measured[-1], x, np.interp(x, measured, grid, left=grid[0]))
    return [int(round(v * 256)) for v in table]


PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "demap" / "pbd_demap_tables_pkg.sv"
RING_STEPS = 9
APSK_RESET_LABELS = [5, 8, 14, 11, 6, 7, 13, 12, 4, 9, 15, 10, 0, 1, 3, 2]


@functools.lru_cache(maxsize=None)
def package_table(name):
    """A constant table of the generated package. The tables are the design's constants, shared
    by the model; prepare checks the blind tables against the model's own simulation."""
    text = PACKAGE.read_text()
    body = text.split(f" {name}(")[1].split("endfunction")[0]
    entries = re.findall(r"(\d+)'d(\d+): return (-?)16's?d(\d+);", body)
    values = [0] * (1 << int(entries[0][0]))
    for _, index, sign, value in entries:
        values[int(index)] = -int(value) if sign else int(value)
    return values


def labels_match(labels):
    """True for a permutation whose labels differ in as many bits as the reset labels do, for
    every pair of points."""
    if sorted(labels) != list(range(16)):
        return False
    value = {point: v for v, point in enumerate(labels)}
    reference = {point: v for v, point in enumerate(APSK_RESET_LABELS)}
    return all(bin(value[a] ^ value[b]).count("1") == bin(reference[a] ^ reference[b]).count("1")
               for a in range(16) for b in range(a + 1, 16))


def ring_step(ratio):
    """Nearest 16APSK blind table, 2.0 to 4.0 in steps of 0.25."""
    return min(max((ratio - 8192 + 512) >> 10, 0), RING_STEPS - 1)


def blind_table(modulation, ratio=11674):
    if modulation == 0:
        return package_table("qpsk_esn0")
    if modulation == 1:
        return package_table("psk8_esn0")
    return package_table(f"apsk16_esn0_ring{ring_step(ratio)}")
GRAY8 = [0, 1, 3, 2, 7, 6, 4, 5]
PSK8_ZERO = [(0, 1, 2, 3), (0, 1, 6, 7), (0, 3, 4, 7)]


def symbol_terms(i, q):
    correlation = abs(i) + abs(q)
    power = (i * i + q * q) >> 8
    error = min(((abs(i) - QPSK_AMPLITUDE) ** 2 + (abs(q) - QPSK_AMPLITUDE) ** 2) >> 8, 0xFFFF)
    return correlation, power, error


def llr_scale(uw_error, uw_count):
    value = max(uw_error, ERROR_FLOOR)
    msb = value.bit_length() - 1
    mantissa = (value >> (msb - 8)) & 0xFF
    product = ((uw_count * LLR_GAIN) & 0xFFFF) * reciprocal(mantissa)
    scale = 0xFFFF if (product >> 15) > 0xFFFF else (product >> 15)
    return scale, msb - 8 + 8


def qpsk_llr(value, scale, shift):
    return max(-LLR_MAX, min(LLR_MAX, (value * scale + (1 << (shift - 1))) >> shift))


def log2_fixed(value):
    msb = value.bit_length() - 1
    shifted = (value << (33 - msb)) & MASK34
    return msb * 65536 + LOG2_FRACTION[(shifted >> 25) & 0xFF]


def normalise(value, msb):
    return ((value >> (msb - 15)) if msb >= 15 else (value << (15 - msb))) & 0xFFFF


def qpsk_quadrature(i, q):
    """Im of sqrt(2) r conj(s) for the decided QPSK point s."""
    return (q if i >= 0 else -q) - (i if q >= 0 else -i)


def psk8_projections(i, q):
    a = (i * QPSK_AMPLITUDE) >> 12
    b = (q * QPSK_AMPLITUDE) >> 12
    c = (i + q) >> 1
    d = (q - i) >> 1
    return [a, c, b, d, -a, -c, -b, -d]


def psk8_quadrature(i, q):
    """Im of sqrt(2) r conj(s) for the decided 8PSK point s: the projection onto the point a
    quarter turn ahead. Ties go to the lowest point index."""
    projection = psk8_projections(i, q)
    decided = projection.index(max(projection))
    return 2 * projection[(decided + 2) % 8]


def psk8_metrics(i, q):
    """Bit metrics of 8PSK and the decision-directed correlation."""
    a = (i * QPSK_AMPLITUDE) >> 12
    b = (q * QPSK_AMPLITUDE) >> 12
    c = (i + q) >> 1
    d = (q - i) >> 1
    projection = [a, c, b, d, -a, -c, -b, -d]
    metrics = []
    for zero in PSK8_ZERO:
        best_zero = max(projection[p] for p in zero)
        best_one = max(projection[p] for p in range(8) if p not in zero)
        metrics.append(best_zero - best_one)
    return metrics, 2 * max(projection)


def apsk_shape(ratio):
    """Ring constants of 16APSK from the outer-to-inner radius ratio (Q4.12)."""
    inner = 0
    for bit in range(12, -1, -1):
        trial = inner | (1 << bit)
        outer = (ratio * trial) >> 12
        if 12 * outer * outer + 4 * trial * trial <= 16 << 24:
            inner = trial
    outer = (ratio * inner) >> 12
    return dict(inner_half=inner >> 1, outer_half=outer >> 1, outer_cos=(outer * 2798) >> 12,
                outer_sin=(outer * 750) >> 12, inner_offset=(((inner * inner) >> 12) * 1448) >> 12,
                outer_offset=(((outer * outer) >> 12) * 1448) >> 12,
                inner_energy=(inner * inner) >> 12, outer_energy=(outer * outer) >> 12)


def apsk_metrics(i, q, shape, labels):
    """Bit metrics of 16APSK; labels[v] is the point that carries bit value v."""
    h1, c, a, b = shape["inner_half"], shape["outer_half"], shape["outer_cos"], shape["outer_sin"]
    k1, k2 = shape["inner_offset"], shape["outer_offset"]
    s, d = i + q, q - i
    u, w = (s * h1) >> 12, (d * h1) >> 12
    terms = [(i * a + q * b) >> 12, (s * c) >> 12, (i * b + q * a) >> 12,
             (q * a - i * b) >> 12, (d * c) >> 12, (q * b - i * a) >> 12]
    metric = [u - k1, w - k1, -u - k1, -w - k1] + [t - k2 for t in terms] + [-t - k2 for t in terms]
    result = []
    for bit in range(4):
        zero = [metric[labels[v]] for v in range(16) if not (v >> (3 - bit)) & 1]
        one = [metric[labels[v]] for v in range(16) if (v >> (3 - bit)) & 1]
        result.append(max(zero) - max(one))
    inner_wins = max(metric[:4]) >= max(metric[4:])
    total = max(metric[:4]) + k1 if inner_wins else max(metric[4:]) + k2
    correlation = min(max(2 * total, 0), (1 << 18) - 1)
    energy = shape["inner_energy"] if inner_wins else shape["outer_energy"]
    return result, correlation, energy


AIDED_OFFSET = 8 << 30
SEGMENT_BITS = 4
SEGMENT = 1 << SEGMENT_BITS
FIT_SHIFT = 13
SEGMENT_INVERSE = [0] + [round(32768 / n) for n in range(1, SEGMENT)]
REFIT_FROM = 6 * 256
AIDED_MARGIN = 256


@functools.lru_cache(maxsize=None)
def aided_table(modulation):
    """Decoder-aided correction tables, read from the generated package so that the model and
    the design share one source."""
    import re
    from pathlib import Path
    name = ["qpsk_aided_esn0", "psk8_aided_esn0", "apsk16_aided_esn0"][modulation]
    text = (Path(__file__).resolve().parents[3] / "rtl" / "demap" / "pbd_demap_tables_pkg.sv").read_text()
    body = text.split(f"{name}(")[1].split("endfunction")[0]
    values = [0] * 512
    for index, sign, value in re.findall(r"9'd(\d+): return (-?)16'sd(\d+);", body):
        values[int(index)] = -int(value) if sign else int(value)
    return values


def count_log2(value):
    msb = value.bit_length() - 1
    return msb * 65536 + LOG2_FRACTION[((value << 8) >> msb) & 0xFF]


def combine(blind, known, data_count, known_count, modulation):
    """Weight the known-symbol estimate against the blind one by the ratio of their spreads."""
    if blind < -2048:
        spread_index = 0
    elif blind >= 6144:
        spread_index = 127
    else:
        spread_index = (blind + 2048) >> 6
    spread = package_table(["qpsk_spread", "psk8_spread", "apsk16_spread"][modulation])[spread_index]
    exponent = count_log2(data_count) - count_log2(known_count) + (spread << 4)
    if exponent < -(8 << 16):
        weight_index = 0
    elif exponent >= 8 << 16:
        weight_index = 255
    else:
        weight_index = (exponent + (8 << 16)) >> 12
    weight = package_table("known_weight")[weight_index]
    result = blind + (((known - blind) * weight + 2048) >> 12)
    return min(max(result, -32768), 32767)


def esn0_q88(correlation, power, energy, table=None, aided=False):
    msb_c = max(correlation.bit_length() - 1, 0)
    msb_p = max(power.bit_length() - 1, 0)
    msb_n = max(energy.bit_length() - 1, 0)
    x = normalise(correlation, msb_c) ** 2
    y = normalise(energy, msb_n) * normalise(power, msb_p)
    offset = (msb_p + msb_n - 33) - 2 * (msb_c - 15)
    return convert(x, y, offset, table, aided)


def mantissa(value, width):
    """value as a mantissa with its leading one at bit width - 1, and the exponent of that bit."""
    msb = value.bit_length() - 1
    if msb >= width - 1:
        return value >> (msb - width + 1), msb - width + 1
    return value << (width - 1 - msb), msb - width + 1


def refit_parts(fitted, segment_real, segment_imag, segment_count, power, data_count, correlation, delta):
    """Signal and total of the refitted decoder-aided ratio, as 32-bit mantissas and exponents."""
    fits = (data_count + SEGMENT - 1) >> SEGMENT_BITS
    square = ((segment_real * segment_real) >> 20) + ((segment_imag * segment_imag) >> 20)
    last = (square * SEGMENT_INVERSE[segment_count]) >> 4
    residual = max(power - fitted - last, 1)
    residual_mantissa, residual_exponent = mantissa(residual, 24)
    power_mantissa, power_exponent = mantissa(max(power, 1), 24)
    total = max((data_count - fits) * power_mantissa, 1)
    shift = power_exponent - residual_exponent
    aligned = (data_count * residual_mantissa) >> shift if shift < 40 else 0
    signal = total - aligned if total > aligned else 1

    # Scale the signal by the square of the corrected share of the correlation
    correlation = max(correlation, 1)
    msb = correlation.bit_length() - 1
    fraction = ((correlation << 8) >> msb) & 0xFF
    relative = delta >> (msb - 15) if msb >= 15 else delta << (15 - msb)
    share = min((min(relative, (1 << 17) - 1) * reciprocal(fraction)) >> 14, 65535)
    kept = 65536 - share
    factor = max((kept * kept) >> 16, 1)
    signal_mantissa, signal_exponent = mantissa(signal, 24)
    scaled_mantissa, scaled_exponent = mantissa(signal_mantissa * factor, 32)
    total_mantissa, total_exponent = mantissa(total, 32)
    return (scaled_mantissa, scaled_exponent + signal_exponent - 16 + power_exponent,
            total_mantissa, total_exponent + power_exponent)


def convert(x, y, offset, table=None, aided=False):
    """Es/N0 of the ratio x / (y - x 2^-offset) through a table."""
    if offset < 0:
        aligned = MASK34 if offset < -1 else (x << 1) & MASK34
    elif offset > 33:
        aligned = 0
    else:
        aligned = x >> offset
    noise = y - aligned if y > aligned else 1
    ratio = log2_fixed(x) - log2_fixed(noise) - offset * 65536
    decibel = ratio * DB_PER_OCTAVE + (AIDED_OFFSET if aided else 0)
    index = 0 if decibel < 0 else min(511, decibel >> 26)
    return (table or QPSK_TABLE)[index]


class Burst:
    """Runs one burst's symbols through the model in arrival order."""

    def __init__(self, modulation=0, ratio=0, labels=None, uw=None):
        self.modulation = modulation
        self.ratio = ratio
        self.uw = [] if uw is None else [int(v) for v in uw]
        self.data_count = 0
        self.known_correlation = 0
        self.known_power = 0
        self.known_count = 0
        self.shape = apsk_shape(ratio) if modulation == 2 else None
        self.labels = labels
        self.uw_error = 0
        self.uw_count = 0
        self.correlation = 0
        self.fitted = 0
        self.segment_real = 0
        self.segment_imag = 0
        self.segment_count = 0
        self.power = 0
        self.count = 0
        self.scale = None

    def symbol(self, kind, i, q):
        correlation, power, error = symbol_terms(i, q)
        llrs = None
        if kind == 1:
            if self.scale is None:
                self.scale = llr_scale(self.uw_error, self.uw_count)
            scale, shift = self.scale
            energy = 4096
            if self.modulation == 1:
                metrics, correlation = psk8_metrics(i, q)
                quadrature = psk8_quadrature(i, q)
            elif self.modulation == 2:
                metrics, correlation, energy = apsk_metrics(i, q, self.shape, self.labels)
                quadrature = 0
            else:
                metrics = [i, q]
                quadrature = qpsk_quadrature(i, q)
            self.segment_real += correlation
            self.segment_imag += quadrature
            self.segment_count += 1
            if self.segment_count == SEGMENT:
                self.fitted += (((self.segment_real * self.segment_real) >> FIT_SHIFT)
                                + ((self.segment_imag * self.segment_imag) >> FIT_SHIFT))
                self.segment_real = self.segment_imag = self.segment_count = 0
            llrs = [qpsk_llr(m, scale, shift) for m in metrics]
            self.correlation += correlation
            self.power += power
            self.count += energy
        if kind != 1:
            if kind == 0:
                value = self.uw[self.uw_count]
                known = (-i if value & 1 else i) + (-q if value & 2 else q)
            else:
                known = i + q
            self.known_correlation += known
            self.known_power += power
            self.known_count = min(self.known_count + 1, 4095)
        else:
            self.data_count = min(self.data_count + 1, 16383)
        if kind == 0:
            self.uw_error = min(self.uw_error + error, (1 << 24) - 1)
            self.uw_count = min(self.uw_count + 1, 255)
        return llrs

    def blind_esn0(self):
        return esn0_q88(self.correlation, self.power, self.count, blind_table(self.modulation, self.ratio))

    def known_esn0(self):
        correlation = self.known_correlation if self.known_correlation > 0 else 1
        return esn0_q88(correlation, self.known_power, self.known_count << 12, aided_table(0), aided=True)

    def esn0(self):
        """Report of a burst whose codeword did not converge."""
        return combine(self.blind_esn0(), self.known_esn0(), self.data_count, self.known_count,
                       self.modulation)

    def fall_back(self, value, margin=AIDED_MARGIN):
        """A decoder-aided value more than 1 dB below the combined estimate gives way to it."""
        combined = self.esn0()
        return combined if value + margin < combined else value

    def correction(self, disagreement):
        """The disagreement in correlation units, twice the metric of every wrong bit."""
        scale, shift = self.scale
        msb = scale.bit_length() - 1
        mantissa = ((scale >> (msb - 8)) if msb >= 8 else (scale << (8 - msb))) & 0xFF
        product = disagreement * reciprocal(mantissa)
        amount = shift - msb - 14
        return (product << amount) if amount >= 0 else (product >> -amount)

    def aided_esn0(self, disagreement, converged=True, margin=AIDED_MARGIN):
        """Final estimate after decoding: the correlation less twice the metric of every
        channel LLR whose sign disagrees with the decoded bit."""
        if not converged or (self.modulation == 2 and not labels_match(self.labels)):
            return self.esn0()
        delta = self.correction(disagreement)
        correlation = max(self.correlation - delta, 1)
        value = esn0_q88(correlation, self.power, self.count, aided_table(self.modulation), aided=True)
        if self.modulation != 2 and value >= REFIT_FROM:
            x, x_exponent, y, y_exponent = refit_parts(
                self.fitted, self.segment_real, self.segment_imag, self.segment_count, self.power,
                self.data_count, self.correlation, delta)
            value = convert(x, y, y_exponent - x_exponent, aided_table(self.modulation), aided=True)
        return value if margin is None else self.fall_back(value, margin)




STORE_SHIFT = 6
STORE_MAX = 255
STORE_LIMIT = 1024
FIT_SEGMENT = 32
BUFFER_COLUMNS = 50
INFO_COLUMNS = 8
FIT_INVERSE = [0] + [((1 << 16) + n) // (2 * n) for n in range(1, FIT_SEGMENT + 1)]


def stored_value(x):
    """A symbol component in steps of 1/64 of SYMBOL_ONE, 9 bits."""
    return min(max((x + 32) >> STORE_SHIFT, -STORE_MAX), STORE_MAX)


class SymbolStore:
    """The first STORE_LIMIT data symbols of every context, as the symbol store rounds them."""

    def __init__(self):
        self.entries = {}

    def write(self, ctx, index, i, q):
        if index < STORE_LIMIT:
            self.entries[(ctx, index)] = (stored_value(i), stored_value(q))

    def read(self, ctx, count):
        return [self.entries[(ctx, j)] for j in range(min(count, STORE_LIMIT))]


def walked(converged, data_count):
    """Whether the burst of a result is walked: a converged codeword with data symbols."""
    return converged and data_count > 0


def row_starts(kprime, zc, filler, data_symbols, qm):
    """First buffer position of every interleaver row, as rate recovery derives it at set-up."""
    size = BUFFER_COLUMNS * zc
    filler_start = kprime - 2 * zc
    starts = []
    for row in range(qm):
        position = (row * data_symbols) % (size - filler)
        if position >= filler_start:
            position += filler
        starts.append(position)
    return starts


class RowWalk:
    """Buffer positions of the interleaver rows, stepped as rate recovery writes them."""

    def __init__(self, zc, filler_start, has_filler, starts):
        self.zc = zc
        self.filler_start = filler_start
        self.has_filler = has_filler
        self.size = BUFFER_COLUMNS * zc
        self.start = list(starts)
        self.walked = []

    def step(self, position):
        position += 1
        if position == self.size:
            position = 0
        if self.has_filler and position == self.filler_start:
            position = INFO_COLUMNS * self.zc
        return position

    def positions(self, count):
        """Positions of every row for data symbols 0 to count - 1, a list per symbol."""
        rows = self.walked[-1] if self.walked else list(self.start)
        if self.walked:
            rows = [self.step(p) for p in rows]
        while len(self.walked) < count:
            self.walked.append(rows)
            rows = [self.step(p) for p in rows]
        return self.walked[:count]


@functools.lru_cache(maxsize=None)
def point_table(modulation, labels=None):
    """Unit point coefficients (round(16384 cos a), round(16384 sin a)) and group of every bit
    value, the first bit of the symbol being the most significant."""
    table = []
    for value in range((4, 8, 16)[modulation]):
        if modulation == 0:
            angle = math.atan2(1 - 2 * (value & 1), 1 - 2 * (value >> 1))
            group = 0
        elif modulation == 1:
            angle = math.pi / 4 * GRAY8[value]
            group = 0
        else:
            point = labels[value]
            if point < 4:
                angle = math.pi / 4 + point * math.pi / 2
                group = 0
            else:
                angle = math.pi / 12 + (point - 4) * math.pi / 6
                group = 1
        table.append((int(math.floor(16384 * math.cos(angle) + 0.5)),
                      int(math.floor(16384 * math.sin(angle) + 0.5)), group))
    return table


def fit_sums(stored, values):
    """Walk sums over the stored symbols, where values[j] is the point table entry of data symbol j."""
    power = fitted = fits = 0
    count = len(stored)
    for start in range(0, count, FIT_SEGMENT):
        groups = {}
        for j in range(start, min(start + FIT_SEGMENT, count)):
            vi, vq = stored[j]
            c, s, group = values[j]
            power += vi * vi + vq * vq
            real, imag, n = groups.get(group, (0, 0, 0))
            groups[group] = (real + vi * c + vq * s, imag + vq * c - vi * s, n + 1)
        for real, imag, n in groups.values():
            a = (real + 128) >> 8
            b = (imag + 128) >> 8
            fitted += ((a * a + b * b) * FIT_INVERSE[n] + (1 << 26)) >> 27
            fits += 1
    return power, fitted, count, fits


def fit_ratio(power, fitted, symbols, fits):
    """Es/N0 (Q8.8) of the walk sums through the QPSK aided table."""
    signal = max(symbols * fitted - fits * power, 1)
    total = max((symbols - fits) * power, 1)
    signal_mantissa, signal_exponent = mantissa(signal, 32)
    total_mantissa, total_exponent = mantissa(total, 32)
    return convert(signal_mantissa, total_mantissa, total_exponent - signal_exponent, aided_table(0),
                   aided=True)


def fit_over_decoded(store, ctx, data_count, modulation, labels, buffer, walk):
    """The walk over the stored symbols of a converged burst against its decoded bits: the sums,
    whether they fit (more symbols than fits) and the Es/N0 that is then reported."""
    count = min(data_count, STORE_LIMIT)
    table = point_table(modulation, None if labels is None else tuple(labels))
    values = []
    for rows in walk.positions(count):
        value = 0
        for position in rows:
            value = 2 * value + int(buffer[position])
        values.append(table[value])
    power, fitted, symbols, fits = fit_sums(store.read(ctx, count), values)
    return dict(power=power, fitted=fitted, symbols=symbols, fits=fits, enough=symbols > fits,
                value=fit_ratio(power, fitted, symbols, fits))
