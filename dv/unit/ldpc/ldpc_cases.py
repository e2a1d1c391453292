"""Write the LDPC engine test cases: channel LLR buffers and expected decodes."""

import os
import sys

import numpy as np
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrLDPCEncode import (_encode, _gen_submat, _lift_basegraph, _load_basegraph,
                                 nrLDPCEncode)

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "..", "rtl", "ldpc"))

import ldpc_model  # noqa: E402
from gen_bg2_schedule import SCHEDULE  # noqa: E402

LANES = 192
LLR_COLUMNS = 50
LLR_MAX = 31
LLR_STEPS = 8  # quantized LLR of a noiseless +1 sample
FILLER_FLOAT = 100.0
LAYER_ROWS = [row for row, _, _ in SCHEDULE]

# Lifting sizes of NR, grouped by set index iLS
LIFTING_SETS = [
    [2, 4, 8, 16, 32, 64, 128, 256],
    [3, 6, 12, 24, 48, 96, 192, 384],
    [5, 10, 20, 40, 80, 160, 320],
    [7, 14, 28, 56, 112, 224],
    [9, 18, 36, 72, 144, 288],
    [11, 22, 44, 88, 176, 352],
    [13, 26, 52, 104, 208],
    [15, 30, 60, 120, 240],
]


def lifting_set(zc):
    for ils, sizes in enumerate(LIFTING_SETS):
        if zc in sizes:
            return ils
    raise ValueError(f"{zc} is not an NR lifting size")


def encode(bits, zc, ils):
    """Encode 10*zc information bits (fillers as -1) into 52*zc codeword bits."""
    k = 10 * zc
    if k > 640:
        coded = nrLDPCEncode(bits.reshape(-1, 1).astype(np.int8), 2)[:, 0].astype(int)
        coded = np.concatenate((bits[:2 * zc], coded))
    else:
        # nrLDPCEncode raises for K <= 640 because it sizes its matrices with Kb < 10,
        # so its encoder core is called with all ten columns and the set of Zc.
        base = _load_basegraph(ils, 2)
        message = np.where(bits < 0, 0, bits).astype(int)
        coded = _encode(message, *_gen_submat(base, 10, zc, 2)).astype(int)
    coded = np.where(coded < 0, 0, coded)
    coded[:k] = np.where(bits < 0, 0, bits)

    # Check every parity equation of the lifted graph
    check = _lift_basegraph(_load_basegraph(ils, 2), zc) @ coded
    assert not np.any(np.mod(check, 2)), "encoder output is not a codeword"
    return coded


def make_job(rng, zc, rows, kprime, snr_db, limit, early_stop, noiseless=False):
    ils = lifting_set(zc)
    k = 10 * zc
    assert rows + 10 <= 52 and kprime <= k
    bits = np.concatenate((rng.integers(0, 2, kprime), -np.ones(k - kprime, dtype=int)))
    coded = encode(bits, zc, ils)
    truth = coded[:k].reshape(10, zc)
    filler = np.zeros(52 * zc, dtype=bool)
    filler[kprime:k] = True

    # BPSK and AWGN on the transmitted columns 2 to rows+9
    sigma = np.sqrt(0.5 * 10 ** (-snr_db / 10))
    symbols = 1.0 - 2.0 * coded
    received = symbols if noiseless else symbols + sigma * rng.standard_normal(coded.size)
    transmitted = np.zeros(52 * zc, dtype=bool)
    transmitted[2 * zc:(rows + 10) * zc] = True
    transmitted &= ~filler

    quantized = np.clip(np.round(received * LLR_STEPS), -LLR_MAX, LLR_MAX).astype(int)
    llr = np.where(transmitted, quantized, 0)
    llr = np.where(filler, LLR_MAX, llr)

    # Floating-point reference on the same channel
    float_llr = np.where(transmitted, 2 * received / sigma ** 2, 0.0)
    float_llr = np.where(filler, FILLER_FLOAT, float_llr)
    decoded, _ = nrLDPCDecode(float_llr[2 * zc:].reshape(-1, 1).copy(), 2, limit,
                              Algorithm="Normalized min-sum", ScalingFactor=0.75)
    decoded = decoded[:, 0]
    float_ok = bool(np.array_equal(decoded, truth.reshape(-1)[:decoded.size]))

    # Fixed-point model of the engine
    app = llr.reshape(52, zc)
    codeword, iterations, converged = ldpc_model.decode_codeword(app, zc, ils, rows, limit,
                                                                 early_stop, LAYER_ROWS)
    hard = codeword[:10]
    model_ok = bool(np.array_equal(hard, truth))
    return dict(zc=zc, ils=ils, rows=rows, kprime=kprime, limit=limit, early_stop=int(early_stop),
                llr=app, truth=truth, hard=hard, decoded=codeword[2:], iterations=iterations,
                converged=int(converged), float_ok=int(float_ok), model_ok=int(model_ok),
                snr_db=snr_db)


def word_hex(values, width):
    """Pack lane values (lane 0 lowest) into a hex string."""
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (lane * width)
    return f"{word:0{LANES * width // 4}x}"


def write_case(folder, name, jobs):
    path = os.path.join(folder, name)
    os.makedirs(path, exist_ok=True)
    with open(os.path.join(path, "jobs.txt"), "w") as handle:
        handle.write(f"{len(jobs)}\n")
        for job in jobs:
            handle.write(" ".join(str(job[key]) for key in (
                "zc", "ils", "rows", "kprime", "limit", "early_stop",
                "iterations", "converged", "float_ok", "model_ok")) + "\n")
    with open(os.path.join(path, "llr.hex"), "w") as handle:
        for job in jobs:
            for column in range(LLR_COLUMNS):
                lanes = np.zeros(LANES, dtype=int)
                lanes[:job["zc"]] = job["llr"][column + 2]
                handle.write(word_hex(lanes, 6) + "\n")
    for key, file_name in (("hard", "model.hex"), ("truth", "truth.hex")):
        with open(os.path.join(path, file_name), "w") as handle:
            for job in jobs:
                for column in range(10):
                    lanes = np.zeros(LANES, dtype=int)
                    lanes[:job["zc"]] = job[key][column]
                    handle.write(word_hex(lanes, 1) + "\n")

    # Decoded codeword of every buffer column, as the engine sends it to the demapper
    with open(os.path.join(path, "decoded.hex"), "w") as handle:
        for job in jobs:
            for column in range(LLR_COLUMNS):
                lanes = np.zeros(LANES, dtype=int)
                lanes[:job["zc"]] = job["decoded"][column]
                handle.write(word_hex(lanes, 1) + "\n")
    successes = sum(job["model_ok"] for job in jobs)
    floats = sum(job["float_ok"] for job in jobs)
    print(f"prepare: {name}: {len(jobs)} jobs, model decodes {successes}, float decodes {floats}")


def main():
    folder = sys.argv[1]
    rng = np.random.default_rng(2026)
    cases = {}

    # Zc = 192 with all 42 rows, noiseless and noisy, and the timing jobs
    jobs = [make_job(rng, 192, 42, 1900, 0.0, 10, True, noiseless=True),
            make_job(rng, 192, 42, 1900, 0.0, 1, False, noiseless=True),
            make_job(rng, 192, 42, 1900, 0.0, 10, False, noiseless=True)]
    for snr_db in (-5.0, -5.5, -5.75):
        jobs.append(make_job(rng, 192, 42, 1900, snr_db, 10, True))
    # Two iterations, the second one settled, so no check pass follows. Its own generator
    # leaves the channels of the other cases as they were.
    jobs.append(make_job(np.random.default_rng(192), 192, 42, 1900, 0.0, 2, False,
                         noiseless=True))
    # Worst-case decode: a channel whose tenth iteration reaches a codeword without settling,
    # so the final parity check runs over every row after the last iteration
    probe = make_job(np.random.default_rng(10), 192, 42, 1900, -5.9, 12, True)
    assert probe["converged"] and probe["iterations"] == 11, "worst-case channel settles elsewhere"
    job = make_job(np.random.default_rng(10), 192, 42, 1900, -5.9, 10, True)
    assert job["converged"] and job["iterations"] == 10
    jobs.append(job)
    cases["zc192"] = jobs

    # Rate 1/5 near the decoding threshold
    jobs = []
    for snr_db in (-6.0, -6.0, -6.25, -6.25, -6.5, -6.5):
        jobs.append(make_job(rng, 192, 42, 1900, snr_db, 10, True))
    for snr_db in (-6.5, -6.5, -6.5, -6.5):
        jobs.append(make_job(rng, 96, 42, 930, snr_db, 8, True))
    cases["threshold"] = jobs

    # Zc = 96 at several rates and SNRs, early stop on and off
    jobs = []
    for rows, snr_db in ((20, -2.0), (20, -3.0), (30, -4.0), (12, 0.0), (12, -1.0), (42, -5.5)):
        for early_stop in (True, False):
            jobs.append(make_job(rng, 96, rows, 930, snr_db, 8, early_stop))
    cases["zc96"] = jobs

    # Small lifting sizes of every set
    jobs = []
    for zc, rows in ((2, 42), (8, 10), (15, 20), (20, 16), (36, 4), (44, 25), (52, 33), (60, 8)):
        kprime = 10 * zc - (zc // 3)
        jobs.append(make_job(rng, zc, rows, kprime, 3.0 - 0.2 * rows, 10, True))
    cases["small_zc"] = jobs

    # Large lifting sizes of every set
    jobs = []
    for zc, rows in ((104, 5), (112, 18), (120, 26), (128, 40), (144, 9), (160, 14), (176, 35),
                     (64, 22)):
        kprime = 10 * zc - 7
        jobs.append(make_job(rng, zc, rows, kprime, 2.0 - 0.2 * rows, 10, True))
    cases["lifting_sets"] = jobs

    # Iteration limit 1 to 10 on one noisy channel, early stop off then on
    jobs = []
    for early_stop in (False, True):
        for limit in range(1, 11):
            job_rng = np.random.default_rng(77)
            jobs.append(make_job(job_rng, 48, 24, 470, -3.5, limit, early_stop))
    cases["iteration_limit"] = jobs

    # Channels whose decode first reaches a codeword in iteration 5 without settling in it, run
    # with a limit of 5 so that the codeword comes in the last iteration, early stop on and off
    jobs = []
    for seed in range(400):
        # Stopping early at 6 of 7 means iteration 6 found the codeword left by iteration 5
        probe = make_job(np.random.default_rng(seed), 48, 24, 470, -3.0, 7, True)
        if probe["converged"] and probe["iterations"] == 6:
            for early_stop in (True, False):
                job = make_job(np.random.default_rng(seed), 48, 24, 470, -3.0, 5, early_stop)
                assert job["converged"] and job["iterations"] == 5
                jobs.append(job)
        if len(jobs) == 4:
            break
    assert len(jobs) == 4, "no channel converges exactly at the limit"
    cases["last_iteration"] = jobs

    # Back-to-back jobs, also used under backpressure and reset
    jobs = []
    for index in range(12):
        zc = (24, 40, 72, 88, 144, 192)[index % 6]
        rows = 4 + (index * 7) % 39
        jobs.append(make_job(rng, zc, rows, 10 * zc - index, 3.8 - 0.21 * rows, 6, index % 3 != 0))
    cases["back_to_back"] = jobs

    # Random sizes, rates, limits and channels
    sizes = sorted(size for sizes in LIFTING_SETS for size in sizes if size <= LANES)
    jobs = []
    for _ in range(24):
        zc = int(rng.choice(sizes))
        rows = int(rng.integers(4, 43))
        kprime = int(rng.integers(max(1, 8 * zc), 10 * zc + 1))
        snr_db = 3.8 - 0.21 * rows + float(rng.uniform(-1.0, 1.0))
        jobs.append(make_job(rng, zc, rows, kprime, snr_db, int(rng.integers(1, 11)),
                             bool(rng.integers(0, 2))))
    cases["random"] = jobs

    for name, jobs in cases.items():
        write_case(folder, name, jobs)


if __name__ == "__main__":
    main()
