"""Demapper test cases: bursts with AWGN, expected LLRs and Es/N0 from the fixed-point model."""

import sys
from pathlib import Path

import numpy as np

import demap_model
from demap_model import Burst

UW_LENGTH = 64
PILOT_PITCH = 128
PILOT_LENGTH = 4
KIND_UW, KIND_DATA, KIND_PILOT = 0, 1, 2
COMBINED_BURSTS = 96
RESIDUAL_PHASE = np.radians(3.0)
RESIDUAL_GAIN = 0.02


GRAY8 = [0, 1, 3, 2, 7, 6, 4, 5]
RESET_LABELS = [5, 14, 8, 11, 4, 15, 9, 10, 6, 13, 7, 12, 0, 3, 1, 2]
APSK_RATIO = {3: 11674, 7: 11674, 9: 10650, 11: 8192, 12: 16384, 13: 9830, 14: 13517}
APSK_LABELS = {3: [12, 14, 15, 13, 4, 0, 8, 10, 2, 6, 7, 3, 11, 9, 1, 5],
               7: RESET_LABELS,
               9: [1, 7, 0, 13, 2, 4, 15, 5, 9, 12, 14, 3, 8, 6, 10, 11],
               11: RESET_LABELS,
               12: RESET_LABELS,
               13: [1, 7, 0, 13, 2, 4, 15, 5, 9, 12, 14, 3, 8, 6, 10, 11],
               14: [3, 0, 9, 12, 6, 15, 1, 10, 13, 4, 7, 2, 11, 8, 14, 5]}
UW_ENTRIES = 8
UW_SYMBOLS = 128
UW_TABLE = np.random.default_rng(5).integers(0, 4, (UW_ENTRIES, UW_SYMBOLS))


def apsk_points(ratio):
    gamma = ratio / 4096
    inner = 4 / np.sqrt(4 + 12 * gamma ** 2)
    points = [inner * np.exp(1j * (np.pi / 4 + p * np.pi / 2)) for p in range(4)]
    points += [gamma * inner * np.exp(1j * (np.pi / 12 + p * np.pi / 6)) for p in range(12)]
    return np.array(points)


def slow_walk(rng, length, rms):
    """A random walk with its mean removed, scaled to the given rms over the burst."""
    walk = np.cumsum(rng.normal(size=length))
    walk -= walk.mean()
    return walk * (rms / np.sqrt(np.mean(walk ** 2)))


def make_burst(rng, esn0_db, data_symbols, gain, modulation, rate_index=3, uw_index=0,
               pitch=PILOT_PITCH, block=PILOT_LENGTH, residual=None, single_chunks=False):
    kinds = [KIND_UW] * UW_LENGTH
    ends = []
    remaining = data_symbols
    while remaining > 0:
        period = min(pitch, remaining)
        kinds += [KIND_DATA] * period + [KIND_PILOT] * block
        remaining -= period
        ends.append(len(kinds) - 1)
    kinds = np.array(kinds)
    bits = rng.integers(0, 2, (len(kinds), 2))
    points = ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)
    sent = bits
    if modulation == 1:
        labels = rng.integers(0, 8, len(kinds))
        psk8 = np.exp(1j * np.pi / 4 * np.array(GRAY8)[labels])
        points = np.where(kinds == KIND_DATA, psk8, points)
        sent = (labels[:, None] >> np.array([2, 1, 0])) & 1
    if modulation == 2:
        values = rng.integers(0, 16, len(kinds))
        apsk = apsk_points(APSK_RATIO[rate_index])[np.array(APSK_LABELS[rate_index])[values]]
        points = np.where(kinds == KIND_DATA, apsk, points)
        sent = (values[:, None] >> np.array([3, 2, 1, 0])) & 1
    uw = UW_TABLE[uw_index, :UW_LENGTH]
    points[:UW_LENGTH] = ((1 - 2 * (uw & 1)) + 1j * (1 - 2 * (uw >> 1))) / np.sqrt(2)
    points[kinds == KIND_PILOT] = (1 + 1j) / np.sqrt(2)
    n0 = 10 ** (-esn0_db / 10)
    noise = np.sqrt(n0 / 2) * (rng.normal(size=len(kinds)) + 1j * rng.normal(size=len(kinds)))
    received = (gain * points + gain * noise) * 4096
    # Apply the slow phase and gain error that tracking leaves on signal and noise alike
    if residual is not None:
        phase_rms, gain_rms = residual
        drift = (1 + slow_walk(rng, len(kinds), gain_rms)) * np.exp(1j * slow_walk(rng, len(kinds), phase_rms))
        received = received * drift
    i = np.clip(np.rint(received.real), -32768, 32767).astype(int)
    q = np.clip(np.rint(received.imag), -32768, 32767).astype(int)
    # Chunks of one to three pilot periods, or of one period each
    if single_chunks:
        return kinds, i, q, list(ends), sent
    chunk_ends = []
    position = 0
    while position < len(ends):
        position = min(len(ends), position + int(rng.integers(1, 4)))
        chunk_ends.append(ends[position - 1])
    return kinds, i, q, chunk_ends, sent


def tracked_burst(rng, esn0_db, rate_index, uw_index):
    """A 16APSK burst with one pilot symbol every 128 data symbols (A = 246, 226 data symbols),
    sent through the datapath and tracking models, whose phase error then grows over each period.
    The engine's model decodes the burst's own LLRs to tell whether the codeword converges."""
    import apsk_study
    from apsk_study import symdp_model
    from pbd_model import code, modem
    apsk_study.UW_LENGTH, apsk_study.PILOT_PITCH, apsk_study.PILOT_LENGTH = UW_LENGTH, 128, 1
    ratio, labels = APSK_RATIO[rate_index], APSK_LABELS[rate_index]
    params = code.code_params(246, 226, 4)
    block, _, bits = code.encode_payload(rng.integers(0, 2, 246), params)
    symbols = modem.map_bits(bits, "16APSK", ratio, labels)
    uw = UW_TABLE[uw_index, :UW_LENGTH]
    uw_bits = sum(int(value) << (2 * n) for n, value in enumerate(uw))

    # Sample, filter and track the burst
    impaired = apsk_study.impaired_burst(rng, uw_bits, symbols, esn0_db)
    burst, kinds, segments, samples = apsk_study.datapath_symbols(impaired, symdp_model.mf_taps(), 2,
                                                                  "coarse")
    tracked = apsk_study.tracked_symbols(impaired, burst, kinds, segments, samples, uw_bits,
                                         "smoother-exact", apsk_study.DD_GAIN)
    i = tracked[:, 0].astype(int)
    q = tracked[:, 1].astype(int)

    # Decode the demapper model's LLRs
    model = Burst(2, ratio, labels, uw)
    llrs = []
    for kind, i_value, q_value in zip(kinds, i, q):
        out = model.symbol(int(kind), int(i_value), int(q_value))
        if out is not None:
            llrs.extend(out)
    decodes = bool(np.array_equal(apsk_study.engine_decode(llrs, params), block))
    sent = np.zeros((len(kinds), 4), dtype=int)
    sent[kinds == KIND_DATA] = bits.reshape(-1, 4)

    # Chunks of one to three pilot periods
    ends = [segment["last"] for segment in segments[1:]]
    chunk_ends = []
    position = 0
    while position < len(ends):
        position = min(len(ends), position + int(rng.integers(1, 4)))
        chunk_ends.append(ends[position - 1])
    return kinds, i, q, chunk_ends, sent, decodes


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


def write_case(folder, name, plan, rng, data_symbols=1000, converged=True, pitch=PILOT_PITCH,
               block=PILOT_LENGTH, residual=None, single_chunks=False, results_after_group=False,
               maker=None):
    """plan: list of groups; each group is a list of (ctx, esn0_db, modulation) bursts whose chunks alternate.

    converged is a flag for every burst or the set of ctx whose codeword converged. With
    results_after_group the engine results of a group follow its last symbol. A maker draws
    each burst in place of make_burst and decides whether its codeword converged.
    """
    stimulus = []
    for entry in range(UW_ENTRIES):
        word = sum(int(value) << (2 * k) for k, value in enumerate(UW_TABLE[entry]))
        stimulus.append(f"U {entry} {word:064x}")
    llr_lines = []
    esn0_lines = []
    errors = []
    for index, ratio in APSK_RATIO.items():
        word = sum(label << (4 * v) for v, label in enumerate(APSK_LABELS[index]))
        stimulus.append(f"T {index} {ratio} {word:016x}")
    for group in plan:
        bursts = []
        for ctx, esn0_db, modulation, *rest in group:
            rate_index = rest[0] if rest else 3
            gain = float(rng.uniform(0.9, 1.1))
            uw_index = int(rng.integers(0, UW_ENTRIES))
            decodes = None
            if maker is None:
                kinds, i, q, chunk_ends, sent = make_burst(rng, esn0_db, data_symbols, gain, modulation,
                                                           rate_index, uw_index, pitch, block, residual,
                                                           single_chunks)
            else:
                kinds, i, q, chunk_ends, sent, decodes = maker(rng, esn0_db, rate_index, uw_index)
            stimulus.append(f"B {ctx} {modulation} {rate_index} {UW_LENGTH} {uw_index}")
            model = Burst(modulation, APSK_RATIO[rate_index], APSK_LABELS[rate_index],
                          UW_TABLE[uw_index, :UW_LENGTH])
            bursts.append(dict(ctx=ctx, db=esn0_db, kinds=kinds, i=i, q=q, ends=chunk_ends,
                               model=model, next=0, chunk=0, qm=[2, 3, 4][modulation],
                               rate_index=rate_index, sent=sent, disagreement=0, decodes=decodes))
        active = list(bursts)
        results = []
        while active:
            for burst in list(active):
                end = burst["ends"][burst["chunk"]]
                pending = None
                for index in range(burst["next"], end + 1):
                    kind = int(burst["kinds"][index])
                    chunk_last = int(index == end)
                    burst_last = int(index == len(burst["kinds"]) - 1)
                    stimulus.append(f"S {burst['ctx']} {kind} {burst['i'][index]} {burst['q'][index]} "
                                    f"{chunk_last} {burst_last}")
                    llrs = burst["model"].symbol(kind, int(burst["i"][index]), int(burst["q"][index]))
                    if llrs is not None and len(REFERENCE_ERRORS[burst["qm"] - 2]) < 20000:
                        model = burst["model"]
                        reference = float_llrs(int(burst["i"][index]), int(burst["q"][index]), model.modulation,
                                               APSK_RATIO[burst["rate_index"]], APSK_LABELS[burst["rate_index"]],
                                               model.uw_error, model.uw_count)
                        REFERENCE_ERRORS[model.modulation] += [abs(a - b) for a, b in zip(llrs, reference)]
                    if llrs is not None:
                        for value, bit in zip(llrs, burst["sent"][index]):
                            if (value < 0) != bool(bit):
                                burst["disagreement"] += abs(value)
                        if pending is not None:
                            llr_lines.append(f"L {burst['ctx']} {pending} 0 0")
                        pending = " ".join(str(v) for v in llrs + [0] * (4 - len(llrs)))
                llr_lines.append(f"L {burst['ctx']} {pending} 1 {burst_last}")
                burst["next"] = end + 1
                burst["chunk"] += 1
                if burst["chunk"] == len(burst["ends"]):
                    active.remove(burst)
                    # Decoder result: every bit decoded as sent, with alternating engines
                    burst_converged = converged if isinstance(converged, bool) else burst["ctx"] in converged
                    if burst["decodes"] is not None:
                        burst_converged = burst["decodes"]
                    result = f"D {burst['ctx']} {burst['disagreement']} {int(burst_converged)}"
                    if results_after_group:
                        results.append(result)
                    else:
                        stimulus.append(result)
                    value = burst["model"].aided_esn0(burst["disagreement"], burst_converged)
                    aided = burst_converged and (burst["model"].modulation != 2
                                           or demap_model.labels_match(APSK_LABELS[burst["rate_index"]]))
                    # The refitted ratio of QPSK and 8PSK is exact, the older 16APSK path is not
                    tolerance = 51 if aided and burst["qm"] == 4 else 0
                    esn0_lines.append(f"N {burst['ctx']} {value} {burst['db']} {tolerance}")
                    errors.append((burst["db"], value / 256 - burst["db"]))
        stimulus += results
    stimulus.append("E")
    (folder / f"{name}.txt").write_text("\n".join(stimulus) + "\n")
    (folder / f"{name}.llr").write_text("\n".join(llr_lines) + "\nE\n")
    (folder / f"{name}.esn0").write_text("\n".join(esn0_lines) + "\nE\n")
    print(f"{name}: {len(stimulus)} symbols, {len(llr_lines)} LLR beats, {len(esn0_lines)} bursts")
    return errors


def main():
    folder = Path(sys.argv[1])
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    write_case(folder, "qpsk_pair", [[(3, 3.0, 0), (12, 10.0, 0)], [(3, 0.0, 0), (20, 15.0, 0)]], rng)
    write_case(folder, "qpsk_low", [[(1, -2.0, 0), (2, 1.0, 0)]], rng, data_symbols=300)
    write_case(folder, "apsk16_mixed", [[(8, 12.0, 2, 3), (9, 8.0, 0)], [(10, 16.0, 2, 9), (8, 20.0, 2, 3)],
                                        [(11, 9.0, 1), (12, 14.0, 2, 9)]], rng)
    write_case(folder, "psk8_mixed", [[(5, 6.0, 1), (6, 4.0, 0)], [(7, 12.0, 1), (5, 18.0, 1)]], rng)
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
    errors = write_case(folder, "one_pilot_16apsk", plan, rng, maker=tracked_burst)
    print_errors("one_pilot_16apsk", errors)
    # Short bursts whose sums are stored back to back and whose results follow at once
    group = [(ctx, 4.0 + ctx % 7, ctx % 3, 7) for ctx in (9, 2, 17, 30, 5, 12)]
    write_case(folder, "back_to_back", [group, [(ctx, 12.0, 0) for ctx in (3, 28, 1, 9)]], rng,
               data_symbols=48, converged={2, 30, 28}, pitch=4, block=4, single_chunks=True,
               results_after_group=True)


def print_errors(name, errors):
    print(f"{name}: model Es/N0 error (dB): point, mean, 95th percentile of |error|")
    for step in sorted({db for db, _ in errors}):
        values = np.array([e for db, e in errors if db == step])
        print(f"  {step:4.1f} dB  mean {values.mean():+.3f}  p95 {np.percentile(abs(values), 95):.3f}")


if __name__ == "__main__":
    main()
