"""Rate recovery test cases built with py3gpp's NR LDPC encoder and rate matcher."""

import sys
from pathlib import Path

import numpy as np
from py3gpp.nrLDPCEncode import nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

LLR_MAX = 31
COLUMNS = 50
LANES = 192
MODULATION = {2: "QPSK", 4: "16QAM"}
LIFTING = sorted({a * 2**j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a * 2**j <= 192})


def code_params(payload_bits, data_symbols, qm):
    kprime = payload_bits + 24
    kb = 10 if kprime > 640 else 9 if kprime > 560 else 8 if kprime > 192 else 6
    zc = min(z for z in LIFTING if kb * z >= kprime)
    return dict(kprime=kprime, zc=zc, k=10 * zc, filler=10 * zc - kprime, ncb=50 * zc,
                e=data_symbols * qm, qm=qm, data_symbols=data_symbols)


def codeword(p, rng):
    """Codeword without the two punctured columns, filler bits as -1."""
    k = p["k"]
    info = np.full(k, -1, dtype=int)
    info[: p["kprime"]] = rng.integers(0, 2, p["kprime"])
    if k > 640:
        return nrLDPCEncode(info.reshape(-1, 1), 2)[:, 0].astype(int)
    # py3gpp's encoder only handles K > 640, and rate recovery never looks at parity
    # structure, so smaller cases use random parity bits
    word = rng.integers(0, 2, 50 * p["zc"])
    word[: k - 2 * p["zc"]] = info[2 * p["zc"]:]
    return word


def interleave(e, qm):
    return np.reshape(e, (qm, len(e) // qm)).ravel(order="F")


def rate_match(word, p):
    if p["qm"] in MODULATION:
        return nrRateMatchLDPC(word.reshape(-1, 1), p["e"], 0, MODULATION[p["qm"]], 1).astype(int)
    plain = nrRateMatchLDPC(word.reshape(-1, 1), p["e"], 0, "BPSK", 1).astype(int)
    return interleave(plain, p["qm"])


def position_map(p):
    """Codeword position of every e-position, from the specification's bit selection."""
    zc = p["zc"]
    start = p["kprime"] - 2 * zc
    kept = p["ncb"] - p["filler"]
    q = np.arange(p["e"]) % kept
    return np.where(q >= start, q + p["filler"], q)


def row_starts(p, word):
    """Expected set-up beat: the filler start and the first position of every row, each as
    column and lane, from the index map, which is checked against py3gpp's rate matcher."""
    zc, d = p["zc"], p["data_symbols"]
    bits = rate_match(word, p)
    positions = position_map(p)
    assert np.array_equal(word[positions], bits.reshape(d, p["qm"]).T.reshape(-1)), \
        "bit selection map disagrees with py3gpp"
    fillers = np.flatnonzero(word == -1)
    filler_start = int(fillers[0]) if fillers.size else p["kprime"] - 2 * zc
    fields = [int(fillers.size > 0), filler_start // zc, filler_start % zc]
    for row in range(4):
        first = int(positions[row * d]) if row < p["qm"] else 0
        fields += [first // zc, first % zc]
    return " ".join(str(field) for field in fields)


def check_interleaver(rng):
    for qm in (2, 4):
        p = code_params(700, 600, qm)
        word = codeword(p, rng)
        plain = nrRateMatchLDPC(word.reshape(-1, 1), p["e"], 0, "BPSK", 1).astype(int)
        ours = interleave(plain, qm)
        theirs = nrRateMatchLDPC(word.reshape(-1, 1), p["e"], 0, MODULATION[qm], 1).astype(int)
        assert np.array_equal(ours, theirs), f"interleaver differs from py3gpp for Qm {qm}"
    print("interleaver matches py3gpp for Qm 2 and 4")


def burst_llrs(p, word, bits, mode, rng, magnitude):
    """Symbol-order LLRs and the expected buffer contents."""
    qm, d = p["qm"], p["data_symbols"]
    sign = 1 - 2 * bits
    if mode == "clean":
        values = sign * magnitude
    else:
        values = np.clip(np.rint(sign * magnitude * 0.6 + rng.normal(0, magnitude * 0.5, len(bits))),
                         -magnitude, magnitude).astype(int)
    symbols = values.reshape(d, qm)
    deinterleaved = symbols.T.reshape(-1)
    positions = position_map(p)
    assert np.array_equal(word[positions], bits.reshape(d, qm).T.reshape(-1)), \
        "bit selection map disagrees with py3gpp"
    expected = np.zeros(COLUMNS * p["zc"], dtype=int)
    for position, value in zip(positions, deinterleaved):
        expected[position] = max(-LLR_MAX, min(LLR_MAX, expected[position] + value))
    expected[word == -1] = LLR_MAX
    return symbols, expected


def columns(p, expected, touched):
    zc = p["zc"]
    rows = []
    for column in range(COLUMNS):
        lanes = np.zeros(LANES, dtype=int)
        if touched[column]:
            lanes[:zc] = expected[column * zc:(column + 1) * zc]
        rows.append(lanes)
    return rows


def write_case(folder, name, bursts, rng, abort=None, mode_chunks=(40, 300)):
    """bursts: list of (ctx, payload_bits, data_symbols, qm, mode, magnitude)."""
    # Row starts of the short bursts that the testbench sends itself (ctx 16 to 31)
    short = code_params(876, 500, 2)
    assert (short["kprime"], short["zc"], short["filler"], short["ncb"]) == (900, 96, 60, 4800)
    lines = [f"Q {row_starts(short, codeword(short, np.random.default_rng(96)))}"]
    plans = []
    for ctx, payload, dsym, qm, mode, magnitude in bursts:
        p = code_params(payload, dsym, qm)
        assert 10 * p["kprime"] <= 9 * p["e"], "rate above 0.9"
        word = codeword(p, rng)
        bits = rate_match(word, p)
        symbols, expected = burst_llrs(p, word, bits, mode, rng, magnitude)
        touched = np.zeros(COLUMNS, dtype=bool)
        touched[np.unique(position_map(p) // p["zc"])] = True
        filler_cols = np.unique(np.where(word == -1)[0] // p["zc"])
        touched[filler_cols] = True
        repeated = p["e"] > p["ncb"] - p["filler"]
        print(f"{name}: ctx {ctx} Qm {qm} Zc {p['zc']} K' {p['kprime']} F {p['filler']} "
              f"E {p['e']} repetition {repeated} mode {mode}")
        lines.append(f"B {ctx} {qm} {p['zc']} {p['kprime']} {p['filler']} {p['ncb']} {dsym} "
                     f"{1000 + ctx} {ctx % 8} {p['e']}")
        lines.append(f"S {ctx} {row_starts(p, word)}")
        cuts = []
        position = 0
        while position < dsym:
            length = int(rng.integers(*mode_chunks))
            cuts.append((position, min(dsym, position + length)))
            position += length
        plans.append(dict(ctx=ctx, p=p, symbols=symbols, cuts=cuts,
                          rows=columns(p, expected, touched)))
    for plan in plans:
        lines.append(f"R {plan['ctx']}")
    # Alternate the bursts' chunks
    order = []
    index = [0] * len(plans)
    while any(index[b] < len(plans[b]["cuts"]) for b in range(len(plans))):
        for b in range(len(plans)):
            if index[b] < len(plans[b]["cuts"]):
                order.append((b, index[b]))
                index[b] += 1
    finished = []
    for b, c in order:
        plan = plans[b]
        if abort is not None and plan["ctx"] == abort[0] and c == abort[1]:
            lines.append(f"A {plan['ctx']}")
            plan["aborted"] = True
        if plan.get("aborted"):
            continue
        first, last = plan["cuts"][c]
        final = c == len(plan["cuts"]) - 1
        for j in range(first, last):
            llr = list(plan["symbols"][j]) + [0] * (4 - plan["p"]["qm"])
            chunk_last = int(j == last - 1)
            burst_last = int(final and chunk_last)
            lines.append(f"L {plan['ctx']} " + " ".join(str(v) for v in llr) + f" {chunk_last} {burst_last}")
        if final:
            finished.append(plan)
    for plan in finished:
        lines.append(f"W {plan['ctx']}")
        for column, lanes in enumerate(plan["rows"]):
            lines.append(f"C {column} " + " ".join(str(v) for v in lanes))
    lines.append("E")
    (folder / f"{name}.txt").write_text("\n".join(lines) + "\n")


def main():
    folder = Path(sys.argv[1])
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20)
    check_interleaver(rng)
    write_case(folder, "qpsk_clean", [(3, 900, 1400, 2, "clean", 12), (9, 1000, 1200, 2, "clean", 9)], rng)
    write_case(folder, "qpsk_noisy", [(1, 640, 1100, 2, "noisy", 14), (2, 1200, 2000, 2, "noisy", 14)], rng)
    write_case(folder, "qam16_repeat", [(4, 700, 1200, 4, "clean", 31), (5, 676, 900, 4, "noisy", 9)], rng)
    write_case(folder, "apsk8_rows", [(6, 800, 1000, 3, "noisy", 12), (7, 1500, 1900, 3, "clean", 20)], rng)
    write_case(folder, "small_lifting", [(10, 24, 200, 2, "clean", 11), (11, 100, 150, 4, "clean", 31),
                                         (12, 300, 400, 3, "noisy", 10)], rng, mode_chunks=(5, 40))
    write_case(folder, "abort", [(13, 900, 1500, 2, "clean", 12), (14, 1000, 1300, 4, "noisy", 10),
                                 (15, 800, 1100, 2, "clean", 7)], rng, abort=(14, 2))
    write_case(folder, "no_filler", [(0, 936, 1100, 2, "noisy", 14),
                                     (8, 1416, 900, 4, "clean", 31)], rng)


if __name__ == "__main__":
    main()
