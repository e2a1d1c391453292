"""Random burst plans on a fixed seed."""

import copy
import math

import numpy as np

from . import code, modem, spec


def expand(definition):
    """Fill the burst list of a definition from its random section."""
    definition = copy.deepcopy(definition)
    options = definition.pop("random")
    rng = np.random.default_rng(options["seed"])
    uw_lengths = definition.get("settings", {}).get("uw_lengths", [64, 32, 128, 96, 64, 48, 80, 112])
    frame_period = definition.get("settings", {}).get("frame_period", 32768)
    bursts = []
    tag = 0x100
    for carrier, entries in sorted(definition["carriers"].items(), key=lambda item: int(item[0])):
        rate = entries[0][1]
        sample = 1 << rate
        position = options.get("first_offset", 200)
        frame = 1
        while frame <= options["frames"]:
            modulation = str(rng.choice(options.get("modulations", ["QPSK"])))
            bits_per_symbol = spec.BITS_PER_SYMBOL[modulation]
            uw_index = int(rng.integers(0, spec.UW_ENTRIES))
            pitch = int(rng.integers(8, min(256, 2 * uw_lengths[uw_index]) + 1))
            payload_bits = int(rng.integers(options.get("payload_min", 24), options.get("payload_max", 800) + 1))
            code_rate = float(rng.choice(options.get("code_rates", [0.2, 0.5, 0.75])))
            data_symbols = code.data_symbols_for_rate(payload_bits, code_rate, bits_per_symbol)
            pilot_length = int(rng.integers(1, 9))
            total = modem.total_symbols(uw_lengths[uw_index], data_symbols, pitch, pilot_length)
            if total < spec.MIN_BURST_SYMBOLS:
                data_symbols += spec.MIN_BURST_SYMBOLS - total
                total = modem.total_symbols(uw_lengths[uw_index], data_symbols, pitch, pilot_length)
            lead = spec.window_lead_samples()
            start = position + lead
            end_sample = start + 2 * (total - 1)
            if end_sample + spec.window_tail_samples() >= (options["frames"] + 1 - frame) * (frame_period >> rate):
                break
            bursts.append(
                {
                    "carrier": int(carrier),
                    "frame": frame,
                    "offset_samples": start,
                    "tag": tag,
                    "modulation": modulation,
                    "rate_index": int(rng.integers(0, spec.APSK_TABLES)),
                    "uw_index": uw_index,
                    "pilot_pitch": pitch,
                    "pilot_length": pilot_length,
                    "payload_bits": payload_bits,
                    "data_symbols": data_symbols,
                    "esn0_db": float(rng.uniform(*options.get("esn0_db", [12.0, 16.0]))),
                    "frequency": float(rng.uniform(-0.02, 0.02)),
                    "timing": float(rng.uniform(-options.get("timing_max", 8.0), options.get("timing_max", 8.0))),
                    "phase": float(rng.uniform(-3.14, 3.14)),
                }
            )
            tag += 1
            gap = int(rng.integers(options.get("gap_min", 4), options.get("gap_max", 200)))
            position = end_sample + 2 * gap - lead
        definition.setdefault("bursts", []).extend(bursts)
        bursts = []
    return definition


def expand_slots(definition):
    """Fill a definition with alternating burst and empty slots for the acquisition run.

    Carrier n's slots are delayed by n/8 of the slot pitch, so that burst ends are spread evenly
    over time, and timing is drawn in samples over +-timing_max.
    """
    definition = copy.deepcopy(definition)
    options = definition.pop("slots")
    rng = np.random.default_rng(options["seed"])
    burst = options["burst"]
    uw_length = definition.get("settings", {}).get("uw_lengths", [64, 32, 128, 96, 64, 48, 80, 112])[burst.get("uw_index", 0)]
    total = modem.total_symbols(uw_length, burst["data_symbols"], burst["pilot_pitch"], burst.get("pilot_length", 4))
    pitch_samples = 2 * total + 2 * spec.window_lead_samples() + 2 * options.get("gap_symbols", 8)
    frame_period = definition.get("settings", {}).get("frame_period", 32768)
    frequency_max = options.get("frequency_max", 0.02)
    timing_max = options.get("timing_max", 31.0)
    carriers = sorted(definition["carriers"], key=int)
    bursts = []
    tag = 0
    for order, carrier in enumerate(carriers):
        rate_ticks = 1 << definition["carriers"][carrier][0][1]
        stagger = (order * pitch_samples // len(carriers)) if options.get("stagger", False) else 0
        for slot in range(options["slots_per_carrier"]):
            transmit = slot % 2 == 0 or not options.get("empty_slots", True)
            levels = options["esn0_db"] if isinstance(options["esn0_db"], list) else [options["esn0_db"]]
            entry = dict(burst)
            entry.update(
                {
                    "carrier": int(carrier),
                    "frame": 1,
                    "offset_samples": spec.window_lead_samples() + 8 + stagger + slot * pitch_samples,
                    "tag": tag,
                    "esn0_db": float(levels[slot % len(levels)]),
                    "frequency": float(rng.uniform(-frequency_max, frequency_max)),
                    "timing": float(rng.uniform(-timing_max, timing_max)),
                    "phase": float(rng.uniform(-math.pi, math.pi)),
                    "transmit": transmit,
                    "post": max(
                        512,
                        frame_period + (spec.window_lead_samples() + 8 + stagger + slot * pitch_samples) * rate_ticks
                        - options.get("post_lead_ticks", 40000),
                    ),
                    "expect": burst.get("expect", "crc_pass|crc_fail") if transmit else "no_detect",
                }
            )
            bursts.append(entry)
            tag += 1
    definition["bursts"] = bursts
    return definition
