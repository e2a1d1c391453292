#!/usr/bin/env python3
"""Packet errors of the loss formats through chains of the bit-exact unit models."""

import argparse
import concurrent.futures
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "ldpc"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "symdp"))
sys.path.insert(0, str(ROOT / "scripts"))

import demap_model  # noqa: E402
import ldpc_model  # noqa: E402
import symdp_model  # noqa: E402
from ldpc_cases import LAYER_ROWS, lifting_set  # noqa: E402
from loss import curve_crossing  # noqa: E402
from pbd_model import code, modem  # noqa: E402

PAYLOAD_BITS = 976
UW_LENGTH = 128
LLR_MAX = 31
SYMBOL_MAX = 32767
PILOT_PITCH = 200
PILOT_LENGTH = 4
GARDNER_GAIN = 16
DD_GAIN = 32
AMPLITUDE = 400.0
HISTORY = 2 * 32 + 12
COARSE_TIMING_ERROR = 0.08

# Formats of make loss: modulation code, name, code rate, bits a symbol
FORMATS = {
    "apsk": (2, "16APSK", 0.75, 4),
    "qpsk": (0, "QPSK", 0.5, 2),
}

# Chains through the datapath and tracking models: coarse timing, phase estimate
SYMDP_CHAINS = {
    "symdp": ("coarse", "pilot"),
    "symdp-timing": ("exact", "pilot"),
    "symdp-timing-phase": ("exact", "true"),
    "symdp-phase": ("coarse", "true"),
    "symdp-timing-slope": ("exact", "slope"),
    "symdp-timing-smoother": ("exact", "smoother"),
    "symdp-timing-burstdd": ("exact", "burstdd"),
    "symdp-timing-ring": ("exact", "ring"),
    "symdp-smoother": ("coarse", "smoother"),
    "symdp-smoother-exact": ("coarse", "smoother-exact"),
    "symdp-timing-smoother-exact": ("exact", "smoother-exact"),
    "symdp-wls": ("coarse", "wls"),
    "symdp-timing-wls": ("exact", "wls"),
    "symdp-timing-uw": ("exact", "uw"),
    "symdp-wls-burstdd": ("coarse", "wls-burstdd"),
}


def alpha_beta_gains(segment):
    """Gains of the former growing-memory phase and slope tracker for the block closing a segment."""
    k = min(segment, 31) + 1
    alpha = (2 * (2 * k - 1) * (1 << 16) * 2 + k * (k + 1)) // (2 * k * (k + 1))
    beta = (6 * (1 << 16) * 2 + k * (k + 1)) // (2 * k * (k + 1))
    return alpha, beta


def alpha_beta_tracking(dp, kinds, segments, burst, uw_bits):
    """The former tracker: an alpha-beta line through each period's own closing block."""
    out = np.zeros((len(kinds), 2), dtype=np.int64)
    phase_a = 0
    centre_a = 0
    slope = 0
    pl = burst["pilot_length"]
    for g, seg in enumerate(segments):
        n = np.arange(seg["first"], seg["last"] + 1, dtype=np.int64)
        if g == 0:
            phase = symdp_model.measure(dp, seg["first"], seg["last"], lambda k: symdp_model.uw_reference(uw_bits, k))
            theta = np.full(len(n), phase << 8, dtype=np.int64)
            phase_a, centre_a, slope = phase, burst["uw_length"] - 1, 0
        else:
            phase = symdp_model.measure(dp, seg["pilot_first"], seg["last"], lambda k: (1, 1))
            centre_b = 2 * seg["pilot_first"] + pl - 1
            distance = centre_b - centre_a
            reciprocal = (1 << 20) // distance
            alpha, beta = alpha_beta_gains(g)
            predicted = (slope * distance) >> 8
            error = symdp_model.wrap(phase - phase_a - predicted, 16)
            phase_b = (phase_a + predicted + ((error * alpha) >> 16)) & 0xFFFF
            step = (beta * reciprocal) >> 8
            slope_new = int(np.clip(slope + ((error * step) >> 20), -(1 << 23), (1 << 23) - 1))
            theta = ((phase_b << 8) + slope_new * (2 * n - centre_b)) & 0xFFFFFF
            theta = (theta + symdp_model.refinement(dp, kinds, n, theta, burst.get("modulation", 0))) & 0xFFFFFF
            phase_a, centre_a, slope = phase_b, centre_b, slope_new
        ri, rq = symdp_model.rotate(dp[n, 0], dp[n, 1], theta)
        out[n, 0] = symdp_model.sat(ri, 16)
        out[n, 1] = symdp_model.sat(rq, 16)
    return out


def unwrap_blocks(measured, centres):
    """Block phases in cycles, unwrapped along the line through the previous two."""
    out = [measured[0]]
    for k in range(1, len(measured)):
        predicted = out[-1] if k == 1 else out[-1] + (out[-1] - out[-2]) * (centres[k] - centres[k - 1]) / (
            centres[k - 1] - centres[k - 2])
        out.append(predicted + ((measured[k] - predicted + 0.5) % 1.0 - 0.5))
    return np.array(out)


def block_phases(dp, segments, burst, uw_bits):
    """Unwrapped phases (cycles), centres (half symbols) and weights of the UW and every pilot block."""
    pl = burst["pilot_length"]
    blocks = [(0, burst["uw_length"] - 1)] + [(seg["pilot_first"], seg["last"]) for seg in segments[1:]]
    measured = [symdp_model.measure(dp, blocks[0][0], blocks[0][1], lambda k: symdp_model.uw_reference(uw_bits, k))]
    measured += [symdp_model.measure(dp, a, b, lambda k: (1, 1)) for a, b in blocks[1:]]
    centres = np.array([burst["uw_length"] - 1.0] + [2.0 * a + pl - 1 for a, _ in blocks[1:]])
    weights = np.array([float(burst["uw_length"])] + [float(pl)] * (len(blocks) - 1))
    return unwrap_blocks(np.array(measured) / 65536.0, centres), centres, weights, measured[0]


def fitted_line(phases, centres, weights, last):
    """Weighted least-squares line through the first blocks, or the UW phase alone."""
    if last == 1:
        return phases[0], 0.0
    a = np.vstack([np.ones(last), centres[:last]]).T * np.sqrt(weights[:last])[:, None]
    return np.linalg.lstsq(a, phases[:last] * np.sqrt(weights[:last]), rcond=None)[0]


def residual_line(z, data, modulation, method):
    """Decision-directed line over the data of a tracked segment, in cycles at each symbol."""
    order = {0: 4, 1: 8, 2: 12}[modulation]
    angle = np.angle(z) / (2 * math.pi)
    error = ((order * angle - (0.0 if modulation == 1 else 0.5) + 0.5) % 1.0 - 0.5) / order
    weight = np.ones(len(z))
    if method == "ring" and modulation == 2:
        # Decide the inner ring on its four directions and weight it by its energy
        inner = np.abs(z) < 0.8 * symdp_model.SYMBOL_ONE
        error = np.where(inner, ((4 * angle) % 1.0 - 0.5) / 4, error)
        weight = np.where(inner, 0.125, 1.0)
    index = np.flatnonzero(data)
    if len(index) == 0:
        return np.zeros(len(z))
    x = np.arange(len(z)) - index.mean()
    w = weight[index]
    if method == "slope" and len(index) > 2:
        a = np.vstack([np.ones(len(index)), x[index]]).T * np.sqrt(w)[:, None]
        fit = np.linalg.lstsq(a, error[index] * np.sqrt(w), rcond=None)[0]
        return fit[0] + fit[1] * x
    return np.full(len(z), np.sum(w * error[index]) / np.sum(w))


def tracking_variant(dp, kinds, segments, burst, uw_bits, method, dd_gain):
    """Tracking of the model, the former tracker or one of the studied variants, then the 16APSK loop."""
    modulation = burst["modulation"]
    if method in ("pilot", "burstdd"):
        out = alpha_beta_tracking(dp, kinds, segments, burst, uw_bits)
    elif method == "smoother-exact":
        out = symdp_model.tracking(dp, kinds, segments, burst, uw_bits)
    elif method in ("slope", "ring"):
        # Correct the former tracker's segments once more by their decisions
        out = alpha_beta_tracking(dp, kinds, segments, burst, uw_bits)
        for seg in segments[1:]:
            n = np.arange(seg["first"], seg["last"] + 1, dtype=np.int64)
            line = residual_line(out[n, 0] + 1j * out[n, 1], kinds[n] == 1, modulation, method)
            ri, rq = symdp_model.rotate(out[n, 0], out[n, 1], np.round(line * 2 ** 24).astype(np.int64) & 0xFFFFFF)
            out[n, 0] = symdp_model.sat(ri, 16)
            out[n, 1] = symdp_model.sat(rq, 16)
    else:
        # Rotate each period along a weighted line through the blocks, then refine it by decisions
        phases, centres, weights, uw_phase = block_phases(dp, segments, burst, uw_bits)
        out = np.zeros((len(kinds), 2), dtype=np.int64)
        for g, seg in enumerate(segments):
            n = np.arange(seg["first"], seg["last"] + 1, dtype=np.int64)
            if g == 0:
                theta = np.full(len(n), uw_phase << 8, dtype=np.int64)
            else:
                last = {"smoother": min(g + 2, len(centres)), "uw": 1}.get(method, g + 1)
                a, b = fitted_line(phases, centres, weights, last)
                theta = np.round((a + b * 2.0 * n) * 2 ** 24).astype(np.int64) & 0xFFFFFF
                theta = (theta + symdp_model.refinement(dp, kinds, n, theta, modulation)) & 0xFFFFFF
            ri, rq = symdp_model.rotate(dp[n, 0], dp[n, 1], theta)
            out[n, 0] = symdp_model.sat(ri, 16)
            out[n, 1] = symdp_model.sat(rq, 16)
    if modulation == 2 and dd_gain:
        out = decision_directed(out, kinds, segments, dd_gain, method in ("burstdd", "wls-burstdd"))
    return out


def decision_directed(tr, kinds, segments, gain, whole_burst):
    """The model's 16APSK loop, restarted every period or run on every symbol of the burst."""
    if not whole_burst:
        return symdp_model.decision_directed(tr, kinds, segments, gain)
    out = tr.copy()
    acc = 0
    updates = []
    for q, n in enumerate(range(segments[1]["first"], len(kinds))):
        if q >= symdp_model.DD_DELAY:
            acc = (acc + updates[q - symdp_model.DD_DELAY]) & 0xFFFFFF
        ri, rq = symdp_model.rotate(np.int64(tr[n, 0]), np.int64(tr[n, 1]), acc)
        out[n, 0] = symdp_model.sat(ri, 16)
        out[n, 1] = symdp_model.sat(rq, 16)
        error = symdp_model.wrap(12 * symdp_model.cordic_phase(int(out[n, 0]), int(out[n, 1])) - 32768, 16)
        updates.append((error * gain) >> symdp_model.DD_SHIFT)
    return out


def rrc(t, beta):
    """Root-raised cosine pulse of the model, vectorized."""
    t = np.asarray(t, dtype=float)
    edge = 1.0 / (4.0 * beta)
    safe = np.where((np.abs(t) < 1e-9) | (np.abs(np.abs(t) - edge) < 1e-9), 0.5, t)
    out = (np.sin(math.pi * safe * (1 - beta)) + 4 * beta * safe * np.cos(math.pi * safe * (1 + beta))) / \
        (math.pi * safe * (1 - (4 * beta * safe) ** 2))
    at_edge = beta / math.sqrt(2.0) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * beta)) +
                                       (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
    out = np.where(np.abs(np.abs(t) - edge) < 1e-9, at_edge, out)
    return np.where(np.abs(t) < 1e-9, 1.0 - beta + 4.0 * beta / math.pi, out)


def shape_burst(symbols, start_sample, tau, sample_count, amplitude, freq_sample, phase0, esn0_db, rng):
    """The model's burst shaping with the pulse evaluated in one step."""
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


def impaired_burst(rng, uw_bits, data, esn0_db):
    """Samples with timing, frequency and phase offsets, and the drawn coarse estimate errors."""
    kinds, segments = symdp_model.layout(UW_LENGTH, PILOT_PITCH, PILOT_LENGTH, len(data))
    total = len(kinds)
    symbols = np.full(total, (1 + 1j) / math.sqrt(2))
    for n in range(UW_LENGTH):
        a, b = symdp_model.uw_reference(uw_bits, n)
        symbols[n] = (a + 1j * b) / math.sqrt(2)
    symbols[kinds == 1] = data

    # Shape and impair the burst
    lag = int(rng.integers(-64, 65))
    tau = float(rng.uniform(0.0, 1.0))
    start_sample = HISTORY + lag
    sample_count = HISTORY + 2 * (total - 1) + HISTORY + 1
    freq_sample = float(rng.uniform(-0.02, 0.02)) / 2.0
    phase0 = float(rng.uniform(-math.pi, math.pi))
    samples_i, samples_q = shape_burst(symbols, start_sample, tau, sample_count, AMPLITUDE, freq_sample, phase0,
                                       esn0_db, rng)

    # Draw coarse estimate errors
    timing_error = float(rng.uniform(-COARSE_TIMING_ERROR, COARSE_TIMING_ERROR))
    frequency = int(round((freq_sample + rng.uniform(-1e-4, 1e-4)) * 2 ** 24))
    phase = int(round((phase0 + rng.uniform(-0.3, 0.3)) * 65536 / (2 * math.pi))) & 0xFFFF
    return dict(samples_i=samples_i, samples_q=samples_q, lag=lag, tau=tau, start_sample=start_sample,
                freq_sample=freq_sample, phase0=phase0, timing_error=timing_error, frequency=frequency,
                phase=phase, total=total, data_symbols=len(data))


def datapath_symbols(impaired, taps, modulation, timing):
    """Datapath model output with the drawn or the exact coarse timing fraction."""
    tau = impaired["tau"]
    if timing == "exact":
        timing_fraction = int(np.clip(math.floor(tau * 256 + 0.5), 0, 255))
    else:
        timing_fraction = int(np.clip(math.floor((tau + impaired["timing_error"]) * 256), 0, 255))
    response = AMPLITUDE * sum(taps[abs(k)] / 32768.0 * float(symdp_model.rrc(np.array([k / 2.0]), 0.25)[0])
                               for k in range(-8, 9))
    gain = int(round(4096 * 256 / response))
    burst = dict(uw_length=UW_LENGTH, pilot_pitch=PILOT_PITCH, pilot_length=PILOT_LENGTH,
                 data_symbols=impaired["data_symbols"], start_sample=impaired["start_sample"],
                 timing_fraction=timing_fraction, frequency=impaired["frequency"], phase=impaired["phase"],
                 gain=gain, modulation=modulation)
    kinds, segments, dp = symdp_model.datapath(impaired["samples_i"], impaired["samples_q"], burst, taps,
                                               GARDNER_GAIN)
    return burst, kinds, segments, dp


def tracked_symbols(impaired, burst, kinds, segments, dp, uw_bits, method, dd_gain):
    """Tracked symbols of one phase estimate, or the datapath symbols rotated by the true phase."""
    if method == "true":
        # Remove the true residual phase line instead of tracking
        start_sample = impaired["start_sample"]
        position = start_sample + impaired["tau"] + 2.0 * np.arange(impaired["total"])
        estimate = 2 * math.pi * (burst["phase"] / 65536.0 + burst["frequency"] / 2.0 ** 24 * (position - start_sample))
        true = impaired["phase0"] + 2 * math.pi * impaired["freq_sample"] * (position - start_sample)
        got = (dp[:, 0] + 1j * dp[:, 1]) * np.exp(-1j * (true - estimate))
        return np.stack([np.round(got.real), np.round(got.imag)], axis=1).astype(np.int64)
    return tracking_variant(dp, kinds, segments, burst, uw_bits, method, dd_gain)


def engine_decode(llrs, params):
    """Rate recovery with saturation to 6 bits, then the engine's fixed-point model."""
    selected = code.deinterleave(np.asarray(llrs), params.bits_per_symbol)
    filler_start = params.k_prime - 2 * params.zc
    positions = np.arange(params.n)
    is_filler = (positions >= filler_start) & (positions < params.k - 2 * params.zc)
    buffer = np.zeros(params.n, dtype=np.int64)
    np.add.at(buffer, np.resize(positions[~is_filler], params.e), selected)
    buffer = np.clip(buffer, -LLR_MAX, LLR_MAX)
    buffer[is_filler] = LLR_MAX
    app = np.concatenate([np.zeros(2 * params.zc, dtype=np.int64), buffer]).reshape(52, params.zc)
    hard, _, _ = ldpc_model.decode(app, params.zc, lifting_set(params.zc), params.rows, 10, True, LAYER_ROWS)
    return hard.reshape(-1)[:params.k_prime]


def fixed_symbols(values, gain):
    scaled = np.round(values * gain * demap_model.SYMBOL_ONE)
    return np.clip(scaled.real, -SYMBOL_MAX, SYMBOL_MAX).astype(int), np.clip(scaled.imag, -SYMBOL_MAX, SYMBOL_MAX).astype(int)


def fixed_llrs(received_uw, received, gain, modulation, ratio, labels):
    """The demapper's model: UW first for the LLR scale, then every data symbol."""
    burst = demap_model.Burst(modulation, ratio, labels)
    ui, uq = fixed_symbols(received_uw, gain)
    di, dq = fixed_symbols(received, gain)
    for i, q in zip(ui, uq):
        burst.symbol(0, int(i), int(q))
    llrs = []
    for i, q in zip(di, dq):
        llrs.extend(burst.symbol(1, int(i), int(q)))
    return llrs


def run_point(arguments):
    fmt, esn0_db, first, packets, seed, ratio, chains, dd_gain = arguments
    modulation, name, rate, bits_per_symbol = FORMATS[fmt]
    labels = modem.default_apsk_labels()
    data_symbols = code.data_symbols_for_rate(PAYLOAD_BITS, rate, bits_per_symbol)
    params = code.code_params(PAYLOAD_BITS, data_symbols, bits_per_symbol)
    noise_variance = 10 ** (-esn0_db / 10)
    sigma = math.sqrt(noise_variance / 2)
    errors = {chain: 0 for chain in chains}
    taps = symdp_model.mf_taps()
    for packet in range(first, first + packets):
        # Draw one packet that every chain shares
        rng = np.random.default_rng([seed, packet])
        payload = rng.integers(0, 2, PAYLOAD_BITS)
        block, _, bits = code.encode_payload(payload, params)
        symbols = modem.map_bits(bits, name, ratio, labels)
        uw = modem.qpsk_points(rng.integers(0, 2, 2 * UW_LENGTH))
        received = symbols + sigma * (rng.standard_normal(len(symbols)) + 1j * rng.standard_normal(len(symbols)))
        received_uw = uw + sigma * (rng.standard_normal(UW_LENGTH) + 1j * rng.standard_normal(UW_LENGTH))
        uw_bits = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62) | \
            (int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
        burst_seed = int(rng.integers(0, 1 << 31))
        impaired = None
        datapaths = {}

        for chain in chains:
            if chain == "float":
                # Decode floating-point max-log LLRs with py3gpp
                llrs = modem.demap_maxlog(received, noise_variance, name, ratio, labels)
                decoded, ok, _ = code.decode_float(llrs, params)
                failed = not ok or not np.array_equal(decoded, block)
            elif chain == "float6":
                # Quantize the same LLRs to quarter natural-log units and 6 bits for the engine's model
                llrs = modem.demap_maxlog(received, noise_variance, name, ratio, labels)
                quantized = np.clip(np.round(4 * llrs), -LLR_MAX, LLR_MAX).astype(int)
                failed = not np.array_equal(engine_decode(quantized, params), block)
            elif chain == "fixed":
                # Run the demapper model on exact symbols with the channel's noise
                fixed = fixed_llrs(received_uw, received, 1.0, modulation, ratio, labels)
                failed = not np.array_equal(engine_decode(fixed, params), block)
            else:
                # Send the burst through the datapath and tracking models first
                timing, method = SYMDP_CHAINS[chain]
                if impaired is None:
                    impaired = impaired_burst(np.random.default_rng(burst_seed), uw_bits, symbols, esn0_db)
                if timing not in datapaths:
                    datapaths[timing] = datapath_symbols(impaired, taps, modulation, timing)
                burst, kinds, segments, dp = datapaths[timing]
                tracked = tracked_symbols(impaired, burst, kinds, segments, dp, uw_bits, method, dd_gain)
                uw = [(uw_bits >> (2 * n)) & 3 for n in range(UW_LENGTH)]
                demapper = demap_model.Burst(modulation, ratio, labels, uw)
                fixed = []
                for kind, (i, q) in zip(kinds, tracked):
                    if kind != 2:
                        out = demapper.symbol(int(kind), int(i), int(q))
                        if out:
                            fixed.extend(out)
                failed = not np.array_equal(engine_decode(fixed, params), block)
            errors[chain] += int(failed)
        if (packet + 1 - first) % 20 == 0:
            print(f"apsk_study: {fmt} {esn0_db:.2f} dB packets {first}..{packet}: {errors}", flush=True)
    return fmt, esn0_db, errors


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--format", choices=list(FORMATS), default="apsk")
    parser.add_argument("--points", type=float, nargs="+", default=[11.4])
    parser.add_argument("--packets", type=int, default=120)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--split", type=int, default=1, help="packet ranges a point, run side by side")
    parser.add_argument("--seed", type=int, default=700)
    parser.add_argument("--first", type=int, default=0, help="number of the first packet")
    parser.add_argument("--ratio", type=int, default=modem.APSK_RATIO_DEFAULT[7])
    parser.add_argument("--dd-gain", type=int, default=DD_GAIN)
    parser.add_argument("--chains", nargs="+", default=["float", "fixed", "symdp"],
                        choices=["float", "float6", "fixed"] + list(SYMDP_CHAINS))
    arguments = parser.parse_args(argv)
    share = arguments.packets // arguments.split
    work = [(arguments.format, p, arguments.first + k * share, share, arguments.seed, arguments.ratio, arguments.chains,
             arguments.dd_gain) for p in arguments.points for k in range(arguments.split)]
    totals = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=arguments.jobs) as pool:
        for _, esn0_db, errors in pool.map(run_point, work):
            point = totals.setdefault(esn0_db, {})
            for key, value in errors.items():
                point[key] = point.get(key, 0) + value
    packets = share * arguments.split
    for esn0_db, errors in sorted(totals.items()):
        print(f"apsk_study: {arguments.format} {esn0_db:.2f} dB, {packets} packets: "
              + ", ".join(f"{key} {value}" for key, value in errors.items()), flush=True)

    # Find each chain's 1% point and its 95% interval as make loss does
    for chain in arguments.chains:
        centre, low, high = curve_crossing([(p, totals[p][chain], packets) for p in sorted(totals)])
        print(f"apsk_study: {arguments.format} {chain}: 1% at " + (
            f"{centre:.2f} dB (95% interval {low if low is None else round(low, 2)} to "
            f"{high if high is None else round(high, 2)} dB)" if centre is not None else "no bracketing points"),
            flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
