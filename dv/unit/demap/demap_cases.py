"""Demapper test cases: bursts with AWGN, expected LLRs and Es/N0 from the fixed-point model."""

import math
import sys
import zlib
from pathlib import Path

import numpy as np

import demap_model
from demap_model import Burst

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from pbd_model import code  # noqa: E402

UW_LENGTH = 64
PILOT_PITCH = 128
PILOT_LENGTH = 4
KIND_UW, KIND_DATA, KIND_PILOT = 0, 1, 2
COMBINED_BURSTS = 96
RESIDUAL_PHASE = np.radians(3.0)
RESIDUAL_GAIN = 0.02

# Result flags of the stimulus: taken at once, or held until the walk of the engine's previous
# result has ended
PROMPT, HELD = 1, 2
KPRIME_MIN = 48
KPRIME_MAX = 1920
DEFAULT_RATES = range(2, 7)
ALL_RATES = range(2, 8)


GRAY8 = [0, 1, 3, 2, 7, 6, 4, 5]
RESET_LABELS = [5, 14, 8, 11, 4, 15, 9, 10, 6, 13, 7, 12, 0, 3, 1, 2]
APSK_RATIO = {3: 11674, 5: 11674, 7: 11674, 9: 10650, 11: 8192, 12: 16384, 13: 9830, 14: 13517}
APSK_LABELS = {3: [12, 14, 15, 13, 4, 0, 8, 10, 2, 6, 7, 3, 11, 9, 1, 5],
               7: RESET_LABELS,
               9: [1, 7, 0, 13, 2, 4, 15, 5, 9, 12, 14, 3, 8, 6, 10, 11],
               11: RESET_LABELS,
               12: RESET_LABELS,
               13: [1, 7, 0, 13, 2, 4, 15, 5, 9, 12, 14, 3, 8, 6, 10, 11],
               14: [3, 0, 9, 12, 6, 15, 1, 10, 13, 4, 7, 2, 11, 8, 14, 5],
               5: [5, 8, 14, 11, 6, 7, 13, 13, 4, 9, 15, 10, 0, 1, 3, 3]}
UW_ENTRIES = 8
UW_SYMBOLS = 128
UW_TABLE = np.random.default_rng(5).integers(0, 4, (UW_ENTRIES, UW_SYMBOLS))


def apsk_points(ratio):
    gamma = ratio / 4096
    inner = 4 / np.sqrt(4 + 12 * gamma ** 2)
    points = [inner * np.exp(1j * (np.pi / 4 + p * np.pi / 2)) for p in range(4)]
    points += [gamma * inner * np.exp(1j * (np.pi / 12 + p * np.pi / 6)) for p in range(12)]
    return np.array(points)


def data_points(bits, modulation, rate_index):
    """Sent points of the data symbols from their bits, b0 first (Symbol maps of the interface)."""
    bits = np.asarray(bits, dtype=int)
    if modulation == 0:
        return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)
    if modulation == 1:
        value = 4 * bits[:, 0] + 2 * bits[:, 1] + bits[:, 2]
        return np.exp(1j * np.pi / 4 * np.array(GRAY8)[value])
    value = 8 * bits[:, 0] + 4 * bits[:, 1] + 2 * bits[:, 2] + bits[:, 3]
    return apsk_points(APSK_RATIO[rate_index])[np.array(APSK_LABELS[rate_index])[value]]


def slow_walk(rng, length, rms):
    """A random walk with its mean removed, scaled to the given rms over the burst."""
    walk = np.cumsum(rng.normal(size=length))
    walk -= walk.mean()
    return walk * (rms / np.sqrt(np.mean(walk ** 2)))


def choose_code(rng, data_symbols, qm):
    """Code parameters of a burst with K' drawn log-uniformly over the valid range."""
    high = min(KPRIME_MAX, (9 * qm * data_symbols) // 10)
    kprime = int(round(math.exp(rng.uniform(math.log(KPRIME_MIN), math.log(high)))))
    params = code.code_params(kprime - 24, data_symbols, qm)
    if not params.valid:
        sys.exit(f"no valid code for {data_symbols} data symbols at Qm {qm}")
    return params


class CodedBits:
    """The decoded buffer of a burst and the bits of its data symbols, taken row by row through
    the buffer as rate recovery writes them."""

    def __init__(self, params, buffer):
        zc = params.zc
        self.params = params
        self.buffer = np.asarray(buffer, dtype=int)
        self.filler_start = params.k_prime - 2 * zc
        self.starts = demap_model.row_starts(params.k_prime, zc, params.filler, params.data_symbols,
                                             params.bits_per_symbol)
        self.walk = demap_model.RowWalk(zc, self.filler_start, params.filler > 0, self.starts)
        positions = np.array(self.walk.positions(params.data_symbols))
        self.bits = self.buffer[positions]

        # Check the row walk against the bit selection and interleaver of the reference model
        codeword = self.buffer.copy()
        codeword[self.filler_start:self.filler_start + params.filler] = -1
        reference = code.rate_match(codeword, params).reshape(-1, params.bits_per_symbol)
        if not np.array_equal(reference, self.bits):
            sys.exit("row walk disagrees with the rate matching of the reference model")

    @classmethod
    def holding(cls, rng, bits):
        """A code without repetition and a buffer whose rows hold the given bits of every data
        symbol, its other positions random."""
        data_symbols, qm = bits.shape
        for _ in range(1000):
            params = choose_code(rng, data_symbols, qm)
            if params.e <= params.n - params.filler:
                break
        else:
            sys.exit(f"no code without repetition for {data_symbols} data symbols at Qm {qm}")
        buffer = rng.integers(0, 2, params.n)
        start = params.k_prime - 2 * params.zc
        buffer[start:start + params.filler] = 0
        starts = demap_model.row_starts(params.k_prime, params.zc, params.filler, data_symbols, qm)
        walk = demap_model.RowWalk(params.zc, start, params.filler > 0, starts)
        buffer[np.array(walk.positions(data_symbols))] = bits
        return cls(params, buffer)

    @classmethod
    def random(cls, rng, params):
        buffer = rng.integers(0, 2, 50 * params.zc)
        start = params.k_prime - 2 * params.zc
        buffer[start:start + params.filler] = 0
        return cls(params, buffer)

    def start_fields(self, ctx):
        """Fields of the start beat: ctx, LLR buffer, Qm, shape and the first position of each row."""
        zc = self.params.zc
        rows = []
        for row in range(4):
            position = self.starts[row] if row < len(self.starts) else 0
            rows += [position // zc, position % zc]
        return [ctx, ctx % 16, self.params.bits_per_symbol, zc, int(self.params.filler > 0),
                self.filler_start // zc, self.filler_start % zc] + rows

    def column_words(self):
        """Hard decisions of the 50 buffer columns, lane l at bit l."""
        zc = self.params.zc
        words = []
        for column in range(50):
            lanes = self.buffer[column * zc:(column + 1) * zc]
            words.append(int("".join(str(int(b)) for b in lanes[::-1]), 2))
        return words


def make_burst(rng, esn0_db, data_symbols, gain, modulation, rate_index=3, uw_index=0, pitch=PILOT_PITCH,
               block=PILOT_LENGTH, residual=None, single_chunks=False, noisier_from=None, data_bits=None):
    """A burst in the unit's format with AWGN. Without data_bits the bits of every symbol are
    drawn here, in the order that the cases have always drawn them."""
    kinds = [KIND_UW] * UW_LENGTH
    ends = []
    remaining = data_symbols
    while remaining > 0:
        period = min(pitch, remaining)
        kinds += [KIND_DATA] * period + [KIND_PILOT] * block
        remaining -= period
        ends.append(len(kinds) - 1)
    kinds = np.array(kinds)
    if data_bits is None:
        # Draw QPSK bits for every modulation first, so that the established cases keep their symbols
        sent = rng.integers(0, 2, (len(kinds), 2))
        if modulation == 1:
            sent = (rng.integers(0, 8, len(kinds))[:, None] >> np.array([2, 1, 0])) & 1
        if modulation == 2:
            sent = (rng.integers(0, 16, len(kinds))[:, None] >> np.array([3, 2, 1, 0])) & 1
    else:
        sent = np.zeros((len(kinds), modulation + 2), dtype=int)
        sent[kinds == KIND_DATA] = data_bits
    points = np.full(len(kinds), (1 + 1j) / np.sqrt(2))
    points[kinds == KIND_DATA] = data_points(sent[kinds == KIND_DATA], modulation, rate_index)
    uw = UW_TABLE[uw_index, :UW_LENGTH]
    points[:UW_LENGTH] = ((1 - 2 * (uw & 1)) + 1j * (1 - 2 * (uw >> 1))) / np.sqrt(2)
    n0 = 10 ** (-esn0_db / 10)
    noise = np.sqrt(n0 / 2) * (rng.normal(size=len(kinds)) + 1j * rng.normal(size=len(kinds)))

    # Double the noise amplitude from a given data symbol on
    if noisier_from is not None:
        data_index = np.cumsum(kinds == KIND_DATA) - 1
        noise = np.where((kinds == KIND_DATA) & (data_index >= noisier_from), 2 * noise, noise)
    received = (gain * points + gain * noise) * 4096

    # Apply the slow phase and gain error that tracking leaves on signal and noise alike
    if residual is not None:
        phase_rms, gain_rms = residual
        drift = (1 + slow_walk(rng, len(kinds), gain_rms)) * np.exp(1j * slow_walk(rng, len(kinds), phase_rms))
        received = received * drift
    i = np.clip(np.rint(received.real), -32768, 32767).astype(int)
    q = np.clip(np.rint(received.imag), -32768, 32767).astype(int)
    if single_chunks:
        return kinds, i, q, list(ends), sent
    return kinds, i, q, chunk_ends(rng, ends), sent


def chunk_ends(rng, ends):
    """Chunks of one to three pilot periods."""
    result = []
    position = 0
    while position < len(ends):
        position = min(len(ends), position + int(rng.integers(1, 4)))
        result.append(ends[position - 1])
    return result


def tracked_burst(rng, esn0_db, rate_index, uw_index, modulation=2, data_symbols=226, decode=True):
    """A burst with one pilot symbol every 128 data symbols, sent through the datapath and
    tracking models, whose phase error then grows over each period. With decode the engine's
    model decodes the burst's own LLRs to tell whether the codeword converges, otherwise every
    codeword is taken as converged."""
    import apsk_study
    from apsk_study import symdp_model
    from pbd_model import modem
    apsk_study.UW_LENGTH, apsk_study.PILOT_PITCH, apsk_study.PILOT_LENGTH = UW_LENGTH, 128, 1
    ratio, labels = APSK_RATIO[rate_index], APSK_LABELS[rate_index]
    qm = modulation + 2
    params = code.code_params(246, data_symbols, qm)
    block, codeword, bits = code.encode_payload(rng.integers(0, 2, 246), params)
    coded = CodedBits(params, np.where(codeword < 0, 0, codeword))
    symbols = modem.map_bits(bits, ["QPSK", "8PSK", "16APSK"][modulation], ratio, labels)
    uw = UW_TABLE[uw_index, :UW_LENGTH]
    uw_bits = sum(int(value) << (2 * n) for n, value in enumerate(uw))

    # Sample, filter and track the burst
    impaired = apsk_study.impaired_burst(rng, uw_bits, symbols, esn0_db)
    burst, kinds, segments, samples = apsk_study.datapath_symbols(impaired, symdp_model.mf_taps(), modulation,
                                                                  "coarse")
    tracked = apsk_study.tracked_symbols(impaired, burst, kinds, segments, samples, uw_bits,
                                         "smoother-exact", apsk_study.DD_GAIN)
    i = tracked[:, 0].astype(int)
    q = tracked[:, 1].astype(int)

    # Decode the demapper model's LLRs
    decodes = True
    if decode:
        model = Burst(modulation, ratio, labels, uw)
        llrs = []
        for kind, i_value, q_value in zip(kinds, i, q):
            out = model.symbol(int(kind), int(i_value), int(q_value))
            if out is not None:
                llrs.extend(out)
        decodes = bool(np.array_equal(apsk_study.engine_decode(llrs, params), block))
    sent = np.zeros((len(kinds), qm), dtype=int)
    sent[kinds == KIND_DATA] = bits.reshape(-1, qm)
    ends = [segment["last"] for segment in segments[1:]]
    return dict(kinds=kinds, i=i, q=q, ends=chunk_ends(rng, ends), sent=sent, decodes=decodes, coded=coded)


def float_llrs(i, q, modulation, ratio, labels, uw_error, uw_count):
    """Floating-point max-log LLRs in quarter nats, with N0 from the same unique-word error sum."""
    if modulation == 0:
        points = np.array([1 + 1j, -1 + 1j, 1 - 1j, -1 - 1j]) / np.sqrt(2)
        values = [0, 2, 1, 3]
        bits = 2
    elif modulation == 1:
        points = np.exp(1j * np.pi / 4 * np.array(GRAY8))
        values = list(range(8))
        bits = 3
    else:
        points = apsk_points(ratio)[np.array(labels)]
        values = list(range(16))
        bits = 4
    n0 = 256 * max(uw_error, 512) / uw_count / 4096 ** 2
    r = (i + 1j * q) / 4096
    distance = np.abs(r - points) ** 2
    result = []
    for bit in range(bits):
        mask = np.array([(v >> (bits - 1 - bit)) & 1 for v in values])
        llr = 4 * (distance[mask == 1].min() - distance[mask == 0].min()) / n0
        result.append(float(np.clip(llr, -31, 31)))
    return result


REFERENCE_ERRORS = {0: [], 1: [], 2: []}


def check_blind_tables():
    """Compare the design's blind tables with the model's own simulated curves."""
    references = [("QPSK", demap_model.QPSK_TABLE, demap_model.blind_table(0)),
                  ("8PSK", demap_model.simulated_table(np.exp(1j * np.pi / 4 * np.arange(8))),
                   demap_model.blind_table(1))]
    for ratio in (8192, 11264, 16384):
        references.append((f"16APSK {ratio / 4096:.2f}", demap_model.simulated_table(apsk_points(ratio)),
                           demap_model.blind_table(2, ratio)))
    for label, reference, design in references:
        # Entries for a true Es/N0 from -1 dB and a measured one up to 24 dB
        worst = max(abs(a - b) for a, b in zip(reference[:385], design[:385]) if b >= -256) / 256
        print(f"{label}: blind table against the model's curve, largest difference {worst:.3f} dB")
        if worst > 0.2:
            sys.exit(f"{label} blind table differs from the model's curve by {worst:.3f} dB")


class Report:
    """Expected Es/N0 report of one engine result."""

    def __init__(self, case, burst, converged):
        model = burst["model"]
        self.burst = burst
        self.walk = demap_model.walked(converged, model.data_count)
        self.fitted = False
        if self.walk:
            fit = demap_model.fit_over_decoded(case.store, burst["ctx"], model.data_count, model.modulation,
                                               APSK_LABELS[burst["rate_index"]], burst["coded"].buffer,
                                               burst["coded"].walk)
            self.fitted = fit["enough"]
        if self.fitted:
            self.value = fit["value"]
            self.tolerance = 0
        else:
            self.value = model.aided_esn0(burst["disagreement"], converged)
            aided = converged and (model.modulation != 2 or demap_model.labels_match(APSK_LABELS[burst["rate_index"]]))
            # The refitted ratio of QPSK and 8PSK is exact, the older 16APSK path is not
            self.tolerance = 51 if aided and burst["qm"] == 4 else 0
        # Keep the report without a walk, to count the bursts in which the walk changes it
        self.plain = model.aided_esn0(burst["disagreement"], converged)


class Case:
    """Stimulus and expected output of one case file, with the symbol store and the engines' pass
    numbers that span its bursts."""

    def __init__(self, name):
        self.name = name
        self.plan = np.random.default_rng(zlib.crc32(name.encode()))
        self.stimulus = []
        for entry in range(UW_ENTRIES):
            word = sum(int(value) << (2 * k) for k, value in enumerate(UW_TABLE[entry]))
            self.stimulus.append(f"U {entry} {word:064x}")
        for index, ratio in APSK_RATIO.items():
            word = sum(label << (4 * v) for v, label in enumerate(APSK_LABELS[index]))
            self.stimulus.append(f"T {index} {ratio} {word:016x}")
        self.llr_lines = []
        self.reports = []
        self.store = demap_model.SymbolStore()
        self.passes = [0, 0]
        self.results = 0
        self.symbols = 0

    def open(self, ctx, esn0_db, modulation, rate_index, drawn, rates=DEFAULT_RATES):
        """Announce a burst: broadcast and row positions."""
        rate_k = int(self.plan.choice(list(rates)))
        uw_index = drawn["uw_index"]
        burst = dict(drawn, ctx=ctx, db=esn0_db, next=0, chunk=0, qm=modulation + 2, rate_index=rate_index,
                     disagreement=0, data_index=0, rate_k=rate_k,
                     model=Burst(modulation, APSK_RATIO[rate_index], APSK_LABELS[rate_index],
                                 UW_TABLE[uw_index, :UW_LENGTH]))
        self.stimulus.append(f"B {ctx} {modulation} {rate_index} {UW_LENGTH} {uw_index} {rate_k}")
        self.stimulus.append("R " + " ".join(str(v) for v in burst["coded"].start_fields(ctx)))
        return burst

    def chunk(self, burst):
        """Send the next chunk of a burst; returns True after its last chunk."""
        end = burst["ends"][burst["chunk"]]
        pending = None
        model = burst["model"]
        burst_last = 0
        for index in range(burst["next"], end + 1):
            kind = int(burst["kinds"][index])
            i, q = int(burst["i"][index]), int(burst["q"][index])
            burst_last = int(index == len(burst["kinds"]) - 1)
            self.stimulus.append(f"S {burst['ctx']} {kind} {i} {q} {int(index == end)} {burst_last}")
            self.symbols += 1
            llrs = model.symbol(kind, i, q)
            if llrs is None:
                continue
            self.store.write(burst["ctx"], burst["data_index"], i, q)
            burst["data_index"] += 1
            if len(REFERENCE_ERRORS[model.modulation]) < 20000:
                reference = float_llrs(i, q, model.modulation, APSK_RATIO[burst["rate_index"]],
                                       APSK_LABELS[burst["rate_index"]], model.uw_error, model.uw_count)
                REFERENCE_ERRORS[model.modulation] += [abs(a - b) for a, b in zip(llrs, reference)]
            for value, bit in zip(llrs, burst["sent"][index]):
                if (value < 0) != bool(bit):
                    burst["disagreement"] += abs(value)
            if pending is not None:
                self.llr_lines.append(f"L {burst['ctx']} {pending} 0 0")
            pending = " ".join(str(v) for v in llrs + [0] * (4 - len(llrs)))
        self.llr_lines.append(f"L {burst['ctx']} {pending} 1 {burst_last}")
        burst["next"] = end + 1
        burst["chunk"] += 1
        return burst["chunk"] == len(burst["ends"])

    def result(self, burst, converged, flags=0, engine=None, columns=None):
        """Engine result of a burst, after the decoded columns of its pass."""
        if engine is None:
            engine = self.results % 2
        self.results += 1
        pass_number = self.passes[engine]
        self.passes[engine] = (pass_number + 1) % 8
        if columns is None:
            columns = demap_model.walked(converged, burst["model"].data_count)
        words = burst["coded"].column_words() if columns else []
        report = Report(self, burst, converged)
        self.stimulus.append(f"D {burst['ctx']} {burst['disagreement']} {int(converged)} {engine} {pass_number} "
                             f"{flags} {int(report.walk)} {len(words)}")
        self.stimulus += [f"C {column} {word:048x}" for column, word in enumerate(words)]
        self.reports.append(report)
        return report

    def write(self, folder):
        esn0_lines = []
        errors = []
        for report in self.reports:
            burst = report.burst
            esn0_lines.append(f"N {burst['ctx']} {report.value} {burst['db']} {report.tolerance}")
            errors.append((burst["db"], report.value / 256 - burst["db"]))
        self.stimulus.append("E")
        (folder / f"{self.name}.txt").write_text("\n".join(self.stimulus) + "\n")
        (folder / f"{self.name}.llr").write_text("\n".join(self.llr_lines) + "\nE\n")
        (folder / f"{self.name}.esn0").write_text("\n".join(esn0_lines) + "\nE\n")
        walks = [report for report in self.reports if report.walk]
        differ = sum(report.value != report.plain for report in walks)
        repeated = sum(report.burst["coded"].params.e > report.burst["coded"].params.n - report.burst["coded"].params.filler
                       for report in self.reports)
        print(f"{self.name}: {self.symbols} symbols, {len(self.llr_lines)} LLR beats, {len(esn0_lines)} bursts "
              f"({repeated} with repeated bits), {len(walks)} walked, {differ} of them reported other than without "
              f"the walk, {sum(not report.fitted for report in walks)} without enough symbols for a fit")
        return errors


def draw_burst(rng, plan, esn0_db, modulation, rate_index, data_symbols, pitch, block, residual, single_chunks,
               noisier_from=None, fresh=False):
    """A burst with AWGN in the unit's burst format. A fresh burst draws random bits for every
    buffer position of a code drawn over the whole range, repetition included. Otherwise the
    symbol bits are drawn as the cases always drew them, and the code (without repetition) and
    the rest of the buffer come from the case's own plan generator, so that the symbols of the
    established cases stay as they were."""
    gain = float(rng.uniform(0.9, 1.1))
    uw_index = int(rng.integers(0, UW_ENTRIES))
    data_bits = None
    coded = None
    if fresh:
        coded = CodedBits.random(rng, choose_code(rng, data_symbols, modulation + 2))
        data_bits = coded.bits
    kinds, i, q, ends, sent = make_burst(rng, esn0_db, data_symbols, gain, modulation, rate_index, uw_index, pitch,
                                         block, residual, single_chunks, noisier_from, data_bits)
    if coded is None:
        coded = CodedBits.holding(plan, sent[kinds == KIND_DATA])
    return dict(kinds=kinds, i=i, q=q, ends=ends, sent=sent, decodes=None, coded=coded, uw_index=uw_index)


def write_case(folder, name, plan, rng, data_symbols=1000, converged=True, pitch=PILOT_PITCH,
               block=PILOT_LENGTH, residual=None, single_chunks=False, results_after_group=False,
               maker=None, rates=DEFAULT_RATES):
    """plan: list of groups; each group is a list of (ctx, esn0_db, modulation) bursts whose chunks alternate.

    converged is a flag for every burst or the set of ctx whose codeword converged. With
    results_after_group the engine results of a group follow its last symbol. A maker draws
    each burst in place of draw_burst and decides whether its codeword converged. Each burst's
    carrier rate is drawn from rates.
    """
    case = Case(name)
    for group in plan:
        bursts = []
        for ctx, esn0_db, modulation, *rest in group:
            rate_index = rest[0] if rest else 3
            if maker is None:
                drawn = draw_burst(rng, case.plan, esn0_db, modulation, rate_index, data_symbols, pitch, block,
                                   residual, single_chunks)
            else:
                rng.uniform(0.9, 1.1)
                drawn = maker(rng, esn0_db, rate_index, int(rng.integers(0, UW_ENTRIES)))
            bursts.append(case.open(ctx, esn0_db, modulation, rate_index, drawn, rates))
        active = list(bursts)
        finished = []
        while active:
            for burst in list(active):
                if case.chunk(burst):
                    active = [other for other in active if other is not burst]
                    finished.append(burst)
                    if not results_after_group:
                        case.result(burst, burst_converged(burst, converged))
        if results_after_group:
            for burst in finished:
                case.result(burst, burst_converged(burst, converged))
    return case.write(folder)


def burst_converged(burst, converged):
    if burst["decodes"] is not None:
        return burst["decodes"]
    return converged if isinstance(converged, bool) else burst["ctx"] in converged


def single(case, rng, ctx, esn0_db, modulation, rate_index=7, data_symbols=1000, pitch=PILOT_PITCH,
           block=PILOT_LENGTH, rates=DEFAULT_RATES, noisier_from=None, residual=None):
    """Open one burst and send all of its chunks."""
    drawn = draw_burst(rng, case.plan, esn0_db, modulation, rate_index, data_symbols, pitch, block, residual, False,
                       noisier_from, fresh=True)
    burst = case.open(ctx, esn0_db, modulation, rate_index, drawn, rates)
    while not case.chunk(burst):
        pass
    return burst


def fit_tracked(folder, name, rng, modulation, points, bursts, data_symbols, rate_index=7):
    """Converged bursts with one-symbol pilot blocks through the datapath and tracking models."""
    def maker(rng, esn0_db, rate_index, uw_index):
        drawn = tracked_burst(rng, esn0_db, rate_index, uw_index, modulation, data_symbols, decode=False)
        return dict(drawn, uw_index=uw_index)
    plan = [[(2 * pair % 32, esn0_db, modulation, rate_index), ((2 * pair + 1) % 32, esn0_db, modulation, rate_index)]
            for esn0_db in points for pair in range(bursts // 2)]
    return write_case(folder, name, plan, rng, maker=maker)


def fit_labels(folder, rng):
    """16APSK with labels other than the reset labels, one table not a permutation, with slow
    residual errors: every burst walked."""
    plan = []
    for step, esn0_db in enumerate(range(6, 16)):
        for pair in range(2):
            rate_index = (3, 9, 13, 14, 5)[(2 * step + pair) % 5]
            plan.append([(2 * pair, float(esn0_db), 2, rate_index), (2 * pair + 1, float(esn0_db), 2, 7)])
    return write_case(folder, "fit_labels", plan, rng, residual=(RESIDUAL_PHASE, RESIDUAL_GAIN))


def fit_rate7(folder, rng):
    """Converged bursts at rate 7 next to bursts at rate 6, all walked, with slow residual errors so
    that the fit and the decoder-aided value differ."""
    case = Case("fit_rate7")
    for esn0_db in range(16):
        for modulation in (0, 1, 2):
            rate_index = 7 if esn0_db % 4 else 13
            pair = [single(case, rng, 2 * modulation + k, float(esn0_db), modulation, rate_index, rates=(rate_k,),
                           residual=(RESIDUAL_PHASE, RESIDUAL_GAIN)) for k, rate_k in enumerate((7, 6))]
            for burst in pair:
                case.result(burst, True)
    return case.write(folder)


def fit_short(folder, rng):
    """Converged bursts of 40 to 128 data symbols, two to four segments."""
    case = Case("fit_short")
    ctx = 0
    for modulation in (0, 1, 2):
        for data_symbols in (40, 63, 64, 65, 100, 127, 128):
            burst = single(case, rng, ctx, 12.0, modulation, data_symbols=data_symbols, pitch=32, block=2)
            case.result(burst, True, columns=True)
            ctx = (ctx + 1) % 32
    return case.write(folder)


def fit_store_limit(folder, rng):
    """Converged bursts longer than the store, 6 dB noisier from data symbol 1,024 on, so that a fit
    over more symbols would read low."""
    case = Case("fit_store_limit")
    plan = [(0, 1023), (0, 1024), (0, 1025), (0, 1300), (0, 4000), (1, 1500), (2, 1100), (2, 3000)]
    for ctx, (modulation, data_symbols) in enumerate(plan):
        burst = single(case, rng, ctx, 12.0, modulation, data_symbols=data_symbols,
                       noisier_from=demap_model.STORE_LIMIT)
        case.result(burst, True)
    return case.write(folder)


def fit_all_contexts(folder, rng):
    """Bursts in all 32 contexts with chunks interleaved, each result given as its burst ends while
    the others still write the store, at every rate, converged or not."""
    case = Case("fit_all_contexts")
    for _ in range(2):
        # Reuse the contexts only after every report of the previous round
        case.stimulus.append("Q")
        bursts = []
        for ctx in range(32):
            modulation = int(rng.integers(0, 3))
            data_symbols = int(rng.integers(70, 1200))
            esn0_db = float(rng.integers(4, 16))
            drawn = draw_burst(rng, case.plan, esn0_db, modulation, 7, data_symbols, 64, 2, None, False, fresh=True)
            bursts.append(case.open(ctx, esn0_db, modulation, 7, drawn, ALL_RATES))
        active = list(bursts)
        while active:
            for burst in list(active):
                if case.chunk(burst):
                    active = [other for other in active if other is not burst]
                    case.result(burst, bool(rng.random() < 0.8))
    return case.write(folder)


def fit_back_to_back(folder, rng):
    """Pairs of results whose second arrives while the walk of the first runs: on the other engine,
    walked or not, converged or not, which is taken at once, and on the same engine, which is held
    until that walk has ended."""
    case = Case("fit_back_to_back")
    kinds = ("other", "other_rate7", "other_failed", "same", "both")
    for index in range(15):
        kind = kinds[index % len(kinds)]
        modulation = index % 3
        ctxs = [(3 * index + k) % 32 for k in range(3 if kind == "both" else 2)]
        rates = [DEFAULT_RATES] * len(ctxs)
        if kind == "other_rate7":
            rates[1] = (7,)
        bursts = [case.open(ctx, 10.0, modulation, 7,
                            draw_burst(rng, case.plan, 10.0, modulation, 7, 1000, PILOT_PITCH, PILOT_LENGTH, None,
                                       False, fresh=True),
                            rate)
                  for ctx, rate in zip(ctxs, rates)]
        active = list(bursts)
        while active:
            for burst in list(active):
                if case.chunk(burst):
                    active = [other for other in active if other is not burst]
        engine = index % 2
        case.result(bursts[0], True, flags=PROMPT, engine=engine)
        if kind == "same":
            case.result(bursts[1], True, flags=HELD, engine=engine)
        elif kind == "both":
            case.result(bursts[1], True, flags=PROMPT, engine=1 - engine)
            case.result(bursts[2], True, flags=HELD, engine=engine)
        else:
            case.result(bursts[1], kind != "other_failed", flags=PROMPT, engine=1 - engine, columns=True)
    return case.write(folder)


def coded_burst(case, rng, ctx, esn0_db, modulation, params, data_symbols, rate_index=7, pitch=32, block=2,
                rates=ALL_RATES):
    """Open one burst whose decoded buffer follows the given code, its data symbols the first of the
    code's rows, and send all of its chunks."""
    coded = CodedBits.random(rng, params)
    uw_index = int(rng.integers(0, UW_ENTRIES))
    gain = float(rng.uniform(0.9, 1.1))
    kinds, i, q, ends, sent = make_burst(rng, esn0_db, data_symbols, gain, modulation, rate_index, uw_index, pitch,
                                         block, data_bits=coded.bits[:data_symbols])
    drawn = dict(kinds=kinds, i=i, q=q, ends=ends, sent=sent, decodes=None, coded=coded, uw_index=uw_index)
    burst = case.open(ctx, esn0_db, modulation, rate_index, drawn, rates)
    while not case.chunk(burst):
        pass
    return burst


def small_code(zc, filler, data_symbols, qm):
    """Code parameters with a lifting size below those that a descriptor can select (Zc 2 to 7),
    so that a row of 1,024 symbols wraps the 50 Zc positions of the buffer many times."""
    k_prime = 10 * zc - filler
    return code.CodeParams(k_prime - 24, data_symbols, qm, k_prime, 10, zc, 10 * zc, filler, 50 * zc,
                           data_symbols * qm, 4, True)


def fit_tiny(folder, rng):
    """Converged bursts of 1 to 33 data symbols, one or two segments. Bursts of one symbol, and
    16APSK bursts of two symbols on both rings, have no more symbols than fits and keep the
    decoder-aided report."""
    case = Case("fit_tiny")
    ctx = 0
    for modulation in (0, 1, 2):
        for data_symbols in (1, 2, 5, 14, 20, 31, 32, 33):
            params = choose_code(rng, max(data_symbols, 32), modulation + 2)
            burst = coded_burst(case, rng, ctx, 12.0, modulation, params, data_symbols)
            case.result(burst, True)
            ctx = (ctx + 1) % 32
    for _ in range(8):
        params = choose_code(rng, 32, 4)
        burst = coded_burst(case, rng, ctx, 12.0, 2, params, 2)
        case.result(burst, True)
        ctx = (ctx + 1) % 32
    unfitted = [report for report in case.reports if report.walk and not report.fitted]
    rings = [report for report in unfitted if report.burst["model"].data_count == 2]
    print(f"fit_tiny: {len(unfitted)} walked bursts without enough symbols, {len(rings)} of them 16APSK on "
          f"both rings")
    if not rings or len(unfitted) == len(case.reports):
        sys.exit("fit_tiny lacks a 16APSK burst on both rings or a fitted burst")
    return case.write(folder)


def fit_small_lifting(folder, rng):
    """Bursts of 1,024 data symbols and more with lifting sizes 2 to 8, with and without fillers,
    whose rows wrap the buffer many times within the stored symbols."""
    case = Case("fit_small_lifting")
    ctx = 0
    for zc in range(2, 9):
        for filler in (0, zc, zc + 1):
            modulation = (zc + filler) % 3
            data_symbols = (1024, 1100, 1040)[filler % 3]
            params = small_code(zc, filler, data_symbols, modulation + 2)
            burst = coded_burst(case, rng, ctx, 10.0, modulation, params, data_symbols, pitch=128, block=4)
            case.result(burst, True)
            ctx = (ctx + 1) % 32
    return case.write(folder)


def filler_codes(qm, data_symbols, lane_zero):
    """Payload sizes whose code has fillers that the first row reaches within the stored symbols,
    off a segment boundary, with the filler start at lane 0 of its column or not."""
    found = []
    for payload in range(24, 1897):
        params = code.code_params(payload, data_symbols, qm)
        start = params.k_prime - 2 * params.zc
        if not params.valid or params.filler == 0 or start >= min(data_symbols, 1024) or start % 32 == 0:
            continue
        if (start % params.zc == 0) == lane_zero and params.zc not in [p.zc for p in found]:
            found.append(params)
    return found


def fit_filler_jump(folder, rng):
    """Bursts whose rows cross the filler jump inside a segment, filler start at lane 0 and not."""
    case = Case("fit_filler_jump")
    ctx = 0
    for modulation in (0, 1, 2):
        for lane_zero in (True, False):
            codes = filler_codes(modulation + 2, 700, lane_zero)
            if not codes:
                sys.exit(f"no code with fillers at lane zero {lane_zero} for modulation {modulation}")
            for params in codes[::max(1, len(codes) // 3)][:3]:
                burst = coded_burst(case, rng, ctx, 10.0, modulation, params, 700, pitch=128, block=4)
                case.result(burst, True)
                ctx = (ctx + 1) % 32
    return case.write(folder)


def fit_step(folder, rng, data_symbols):
    """Converged QPSK, 8PSK and 16APSK bursts of one length, for the time from result to report."""
    name = f"fit_step_{data_symbols}"
    case = Case(name)
    for ctx in range(6):
        modulation = ctx % 3
        params = choose_code(rng, data_symbols, modulation + 2)
        burst = coded_burst(case, rng, ctx, 10.0, modulation, params, data_symbols, pitch=128, block=4)
        case.result(burst, True)
    return case.write(folder)


def fit_float(stored, points, groups):
    """Es/N0 of a gain fitted to every segment of 32 data symbols and group, in floating point."""
    count = len(stored)
    segment = np.arange(count) // demap_model.FIT_SEGMENT
    term = stored * np.conj(points)
    fitted = 0.0
    fits = 0
    for group in np.unique(groups):
        mask = groups == group
        total = segment[-1] + 1
        correlation = np.bincount(segment[mask], term[mask].real, total) + 1j * np.bincount(
            segment[mask], term[mask].imag, total)
        weight = np.bincount(segment[mask], np.abs(points[mask]) ** 2, total)
        used = weight > 0
        fitted += float((np.abs(correlation[used]) ** 2 / weight[used]).sum())
        fits += int(used.sum())
    power = float((np.abs(stored) ** 2).sum())
    return 10 * math.log10((count * fitted - fits * power) / (count * (power - fitted)))


def check_fit(rng):
    """The fit without noise reads the top of the QPSK table, and with noise alone it agrees with a
    floating-point fit on the same stored symbols and, over many bursts, with the channel's Es/N0."""
    top = demap_model.aided_table(0)[511]
    failed = False
    count = demap_model.STORE_LIMIT
    for modulation, label in enumerate(("QPSK", "8PSK", "16APSK")):
        qm = modulation + 2
        table = demap_model.point_table(modulation, tuple(APSK_LABELS[7]))
        for esn0_db in (None, 0.0, 5.0, 10.0, 15.0):
            bursts = 1 if esn0_db is None else 100
            values = []
            worst = 0.0
            for _ in range(bursts):
                bits = rng.integers(0, 2, (count, qm))
                points = data_points(bits, modulation, 7)
                gain = rng.uniform(0.9, 1.1) * np.exp(1j * rng.uniform(-np.pi, np.pi))
                received = gain * points
                if esn0_db is not None:
                    n0 = 10 ** (-esn0_db / 10)
                    noise = rng.normal(size=count) + 1j * rng.normal(size=count)
                    received = received + gain * np.sqrt(n0 / 2) * noise
                i = np.clip(np.rint(received.real * 4096), -32768, 32767).astype(int)
                q = np.clip(np.rint(received.imag * 4096), -32768, 32767).astype(int)
                stored = [(demap_model.stored_value(int(a)), demap_model.stored_value(int(b))) for a, b in zip(i, q)]
                weights = 1 << np.arange(qm - 1, -1, -1)
                entries = [table[int(v)] for v in bits @ weights]
                value = demap_model.fit_ratio(*demap_model.fit_sums(stored, entries))
                if esn0_db is None:
                    quantized = np.array([complex(a, b) for a, b in stored]) / 64
                    snr = 10 * math.log10(np.sum(np.abs(points) ** 2)
                                          / np.sum(np.abs(quantized / gain - points) ** 2))
                    print(f"{label}: fit without noise {value / 256:.3f} dB, top of the table {top / 256:.3f} dB, "
                          f"stored symbols {snr:.1f} dB")
                    failed |= value != top
                    continue
                unit = np.exp(1j * np.angle(points))
                groups = (np.abs(points) > 0.75).astype(int)
                reference = fit_float(np.array([complex(a, b) for a, b in stored]), unit, groups)
                worst = max(worst, abs(value / 256 - reference))
                values.append(value / 256 - esn0_db)
            if esn0_db is None:
                continue
            rho = 10 ** (esn0_db / 10)
            kappa = 0.237 if modulation == 2 else 0.0
            sigma = 10 / math.log(10) * math.sqrt((1 + 2 / rho + kappa) / count)
            mean = float(np.mean(values))
            print(f"{label} {esn0_db:4.1f} dB: fit mean error {mean:+.3f} dB over {bursts} bursts (allowed "
                  f"{3 * sigma / math.sqrt(bursts) + 0.04:.3f}), largest difference to the floating-point fit "
                  f"{worst:.3f} dB")
            # The conversion reads 8-bit log2 mantissas and a table in steps of 1/16 dB
            failed |= abs(mean) > 3 * sigma / math.sqrt(bursts) + 0.04 or worst > 0.1
    if failed:
        sys.exit("the fit over decoded symbols disagrees with its floating-point form or with the channel")


def main():
    folder = Path(sys.argv[1])
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    check_fit(np.random.default_rng(11))
    write_case(folder, "qpsk_pair", [[(3, 3.0, 0), (12, 10.0, 0)], [(3, 0.0, 0), (20, 15.0, 0)]], rng, rates=ALL_RATES)
    write_case(folder, "qpsk_low", [[(1, -2.0, 0), (2, 1.0, 0)]], rng, data_symbols=300, rates=ALL_RATES)
    write_case(folder, "apsk16_mixed", [[(8, 12.0, 2, 3), (9, 8.0, 0)], [(10, 16.0, 2, 9), (8, 20.0, 2, 3)],
                                        [(11, 9.0, 1), (12, 14.0, 2, 9)]], rng, rates=ALL_RATES)
    write_case(folder, "psk8_mixed", [[(5, 6.0, 1), (6, 4.0, 0)], [(7, 12.0, 1), (5, 18.0, 1)]], rng, rates=ALL_RATES)
    failed = False
    for modulation, label in enumerate(("QPSK", "8PSK", "16APSK")):
        errors = np.array(REFERENCE_ERRORS[modulation])
        print(f"{label}: fixed-point model against floating-point max-log over {len(errors)} LLRs: "
              f"max |error| {errors.max():.2f}, within 1.0 for {np.mean(errors <= 1.0) * 100:.2f}%")
        if len(errors) == 0 or errors.max() > 2.0 or np.mean(errors <= 1.0) < 0.99:
            failed = True
    if failed:
        sys.exit("fixed-point model disagrees with the floating-point max-log reference")
    check_blind_tables()
    write_case(folder, "blind_fallback", [[(4, 3.0, 0), (5, 9.0, 1)], [(6, 12.0, 2, 7)]], rng,
               converged=False)
    for modulation, name in ((0, "esn0_sweep"), (1, "esn0_sweep_8psk"), (2, "esn0_sweep_16apsk")):
        sweep = []
        for step in range(16):
            for pair in range(20):
                sweep.append([(2 * pair % 32, float(step), modulation, 7),
                              ((2 * pair + 1) % 32, float(step), modulation, 7)])
        errors = write_case(folder, name, sweep, rng)
        print_errors(name, errors)
    # Bursts whose codeword did not converge, in the default burst format
    for modulation, name in ((0, "combined_sweep"), (1, "combined_sweep_8psk"), (2, "combined_sweep_16apsk")):
        sweep = []
        for step in range(16):
            for pair in range(COMBINED_BURSTS // 2):
                sweep.append([(2 * pair % 32, float(step), modulation, 7),
                              ((2 * pair + 1) % 32, float(step), modulation, 7)])
        errors = write_case(folder, name, sweep, rng, converged=False, pitch=64, block=4)
        print_errors(name, errors)
    # 16APSK at the ends of the ring ratio range and with other labels
    sweep = []
    for step in range(9, 16):
        for pair in range(COMBINED_BURSTS // 2):
            rate_index = (11, 12, 13, 14)[pair % 4]
            sweep.append([(2 * pair % 32, float(step), 2, rate_index), ((2 * pair + 1) % 32, float(step), 2, rate_index)])
    errors = write_case(folder, "combined_rings", sweep, rng, converged=False, pitch=64, block=4)
    print_errors("combined_rings", errors)
    # Symbols with the slow residual phase (3 degrees rms) and gain (2 % rms) error of tracking
    for modulation, label in ((0, "qpsk"), (1, "8psk"), (2, "16apsk")):
        for converged, name, pairs, pitch in ((True, f"residual_sweep_{label}", 20, PILOT_PITCH),
                                              (False, f"residual_combined_{label}", COMBINED_BURSTS // 4, 64)):
            sweep = []
            for step in range(16):
                for pair in range(pairs):
                    sweep.append([(2 * pair % 32, float(step), modulation, 7),
                                  ((2 * pair + 1) % 32, float(step), modulation, 7)])
            errors = write_case(folder, name, sweep, rng, converged=converged, pitch=pitch, block=4,
                                residual=(RESIDUAL_PHASE, RESIDUAL_GAIN))
            print_errors(name, errors)
    # Tracked 16APSK bursts with one pilot symbol every 128 data symbols, decoded by the model
    plan = [[(2 * pair % 32, esn0_db, 2, 7), ((2 * pair + 1) % 32, esn0_db, 2, 7)]
            for esn0_db in (8.0, 9.3, 12.0) for pair in range(24)]

    def decoded_maker(rng, esn0_db, rate_index, uw_index):
        return dict(tracked_burst(rng, esn0_db, rate_index, uw_index), uw_index=uw_index)
    errors = write_case(folder, "one_pilot_16apsk", plan, rng, maker=decoded_maker)
    print_errors("one_pilot_16apsk", errors)
    # Short bursts whose sums are stored back to back and whose results follow at once
    group = [(ctx, 4.0 + ctx % 7, ctx % 3, 7) for ctx in (9, 2, 17, 30, 5, 12)]
    write_case(folder, "back_to_back", [group, [(ctx, 12.0, 0) for ctx in (3, 28, 1, 9)]], rng,
               data_symbols=48, converged={2, 30, 28}, pitch=4, block=4, single_chunks=True,
               results_after_group=True)
    # The fit over decoded symbols
    for modulation, label, points, data_symbols in ((2, "16apsk", (8.0, 9.3, 12.0), 226),
                                                     (1, "8psk", (4.0, 8.0, 12.0), 273),
                                                     (0, "qpsk", (3.0, 6.0, 9.0), 410)):
        name = f"fit_one_pilot_{label}"
        print_errors(name, fit_tracked(folder, name, rng, modulation, points, 24, data_symbols))
    print_errors("fit_labels", fit_labels(folder, rng))
    print_errors("fit_rate7", fit_rate7(folder, rng))
    fit_short(folder, rng)
    print_errors("fit_store_limit", fit_store_limit(folder, rng))
    fit_all_contexts(folder, rng)
    fit_back_to_back(folder, rng)
    fit_tiny(folder, rng)
    fit_small_lifting(folder, rng)
    fit_filler_jump(folder, rng)
    for data_symbols in (32, 256, 512, 1024, 2000):
        fit_step(folder, rng, data_symbols)


def print_errors(name, errors):
    print(f"{name}: model Es/N0 error (dB): point, mean, 95th percentile of |error|")
    for step in sorted({db for db, _ in errors}):
        values = np.array([e for db, e in errors if db == step])
        print(f"  {step:4.1f} dB  mean {values.mean():+.3f}  p95 {np.percentile(abs(values), 95):.3f}")


if __name__ == "__main__":
    main()
