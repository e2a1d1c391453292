#!/usr/bin/env python3
# Detector test cases and their expected results

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import detect_model as dm  # noqa: E402

UW_LENGTHS = [128, 64, 32, 100, 128, 48, 80, 128]
THRESHOLD = 0x0680
NOISE_SHIFT = 2


def uw_table(rng):
    return [int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62)
            | (int(rng.integers(0, 1 << 62)) << 124) | (int(rng.integers(0, 1 << 62)) << 186)
            for _ in range(8)]


def write_case(folder, name, uws, slots, threshold=THRESHOLD, noise_shift=NOISE_SHIFT):
    path = os.path.join(folder, name)
    os.makedirs(path, exist_ok=True)
    model = dm.Detector(threshold, noise_shift)
    misses = 0
    false_alarms = 0
    present_count = 0
    with open(os.path.join(path, "samples.hex"), "w") as samples, \
            open(os.path.join(path, "bursts.hex"), "w") as bursts:
        for number, slot in enumerate(slots):
            xi, xq, info, carrier, entry = slot
            result = model.run(xi, xq, uws[entry] & ((1 << 256) - 1), UW_LENGTHS[entry], carrier)
            present = "start" in info
            truth = int(np.round(info["start"])) if present else 0
            if present:
                present_count += 1
                if not result["accept"] or abs(result["lag"] - info["start"]) > 1.0:
                    misses += 1
            elif result["accept"]:
                false_alarms += 1
            for word in dm.pack_words(xi, xq):
                samples.write(f"{word:024x}\n")
            tag = number & 0xFFFF
            fields = [(carrier, 8), (entry, 8), (int(present) | (int(result["accept"]) << 1), 8),
                      (truth & 0xFF, 8), (result["lag"] & 0xFF, 8), (result["metric"], 16),
                      (result["noise"], 16), (tag, 16), (0x1000 + number, 32), (0, 8)]
            value = 0
            position = 0
            for field, width in fields:
                value |= (field & ((1 << width) - 1)) << position
                position += width
            bursts.write(f"{value:032x}\n")
    with open(os.path.join(path, "uw.hex"), "w") as table:
        for entry in range(8):
            table.write(f"{(UW_LENGTHS[entry] << 256) | (uws[entry] & ((1 << 256) - 1)):066x}\n")
    with open(os.path.join(path, "params.hex"), "w") as params:
        params.write(f"{len(slots):08x}\n{threshold:08x}\n{noise_shift:08x}\n")
    print(f"{name}: {len(slots)} slots, {present_count} bursts, model misses {misses}, "
          f"model false detections {false_alarms}", flush=True)


def main():
    folder = sys.argv[1]
    rng = np.random.default_rng(2026)
    uws = uw_table(rng)

    # Mixed lengths, levels and empty slots
    slots = []
    carrier_scale = rng.uniform(250, 420, 8)
    for carrier in range(8):
        xi, xq, info = dm.make_slot(rng, uws[0], UW_LENGTHS[0], 0.0, False, scale=carrier_scale[carrier])
        slots.append((xi, xq, info, carrier, 0))
    for number in range(48):
        entry = int(rng.integers(0, 8))
        carrier = int(rng.integers(0, 8))
        present = number % 4 != 3
        xi, xq, info = dm.make_slot(rng, uws[entry], UW_LENGTHS[entry], rng.uniform(4, 9), present,
                                    scale=carrier_scale[carrier])
        slots.append((xi, xq, info, carrier, entry))
    write_case(folder, "basic", uws, slots)

    # Peaks on and near the window edges
    slots = []
    for _ in range(2):
        xi, xq, info = dm.make_slot(rng, uws[0], UW_LENGTHS[0], 0.0, False)
        slots.append((xi, xq, info, 1, 0))
    for start in [-64.0, 64.0, -63.7, 63.6, -64.0, 64.0, 0.0, -64.0]:
        entry = [0, 2, 1, 3, 2, 0, 4, 5][len(slots) - 2]
        xi, xq, info = dm.make_slot(rng, uws[entry], UW_LENGTHS[entry], 8.0, True, start=start)
        slots.append((xi, xq, info, 1, entry))
    write_case(folder, "edge", uws, slots)

    # Equal metrics on every lag, and a silent window. A UW of one repeated symbol matches a
    # constant window at every lag, so both constant windows are detected.
    slots = []
    flat = np.full(dm.SLOT_WORDS * dm.WORD_SAMPLES, 300, dtype=np.int64)
    silent = np.zeros(dm.SLOT_WORDS * dm.WORD_SAMPLES, dtype=np.int64)
    slots.append((silent, silent, {}, 3, 0))
    slots.append((flat, -flat, {}, 4, 0))
    slots.append((flat, flat, {}, 5, 0))
    write_case(folder, "ties", [0] + uws[1:], slots, threshold=0x0080)

    # Strong bursts followed by weaker bursts and by empty slots on the same carrier
    strong_rng = np.random.default_rng(316)
    slots = []
    sequence = [
        (7, "apsk", 20.0, None, None), (2, "apsk", 20.0, None, None), (4, None, 0, None, None),
        (7, "qpsk", 12.0, -1.1, 0.012), (2, None, 0, None, None), (4, None, 0, None, None),
        (7, "apsk", 20.0, None, None), (2, None, 0, None, None), (4, "apsk", 20.0, None, None),
        (7, "qpsk", 12.0, None, None), (2, None, 0, None, None), (4, "qpsk", 12.0, None, None),
        (7, "qpsk", 6.0, None, None), (2, "qpsk", 12.0, 30.4, -0.02), (4, None, 0, None, None),
        (7, None, 0, None, None), (2, None, 0, None, None), (4, None, 0, None, None),
        (7, "qpsk", 12.0, None, None), (2, "apsk", 20.0, -40.2, None), (4, "qpsk", 6.0, None, None),
        (7, None, 0, None, None), (2, None, 0, None, None), (4, None, 0, None, None),
    ]
    for carrier, kind, esn0, start, freq in sequence:
        xi, xq, info = dm.make_slot(strong_rng, uws[1], UW_LENGTHS[1], esn0, kind is not None, start=start,
                                    freq=freq, scale=40.0, apsk=(kind == "apsk"))
        slots.append((xi, xq, info, carrier, 1))
    write_case(folder, "strong_then_weak", uws, slots)

    # Tails of strong bursts inside the next window of the carrier
    tail_rng = np.random.default_rng(317)
    slots = []
    sequence = [(None, False), (None, False), (None, False), ((20, 20.0), False), ((10, 20.0), True),
                ((30, 20.0), False), ((4, 20.0), True), ((20, 20.0), False)]
    for tail, present in sequence:
        xi, xq, info = dm.make_slot(tail_rng, uws[1], UW_LENGTHS[1], 12.0, present, start=0.3 if present else None,
                                    scale=40.0, tail=tail)
        slots.append((xi, xq, info, 5, 1))
    write_case(folder, "strong_tail", uws, slots)

    # Bursts between neighbours 10 dB stronger: a tail before the UW and a head after a short
    # burst. Empty slots get the same neighbours 10 dB above the acquisition operating point.
    neighbour_rng = np.random.default_rng(318)
    slots = []
    for number in range(32):
        present = number % 4 != 3
        if present:
            start = float(neighbour_rng.uniform(-64, 64)) if number % 2 else float(neighbour_rng.uniform(-64, -40))
            gap = int(neighbour_rng.integers(2, 13))
            after = int(neighbour_rng.integers(2, 13))
            options = dict(start=start, freq=float(neighbour_rng.uniform(-0.025, 0.025)), length=132,
                           tail=(gap - start / 2, 13.0), head=(dm.S0 + start + 2 * (132 + after), 13.0))
        else:
            options = dict(tail=(int(neighbour_rng.integers(-4, 33)), 7.0),
                           head=(dm.S0 + 2 * int(neighbour_rng.integers(100, 160)), 7.0))
        xi, xq, info = dm.make_slot(neighbour_rng, uws[0], UW_LENGTHS[0], 3.0, present, **options)
        slots.append((xi, xq, info, 6, 0))
    write_case(folder, "strong_neighbour", uws, slots)

    # Acquisition at the rate-1/5 point, the first slot of every carrier a burst
    slots = []
    order = np.r_[np.ones(8, bool), rng.permutation(np.r_[np.ones(1992, bool), np.zeros(2000, bool)])]
    for number, present in enumerate(order):
        xi, xq, info = dm.make_slot(rng, uws[0], UW_LENGTHS[0], -3.0, bool(present),
                                    freq=rng.uniform(-0.025, 0.025))
        slots.append((xi, xq, info, number % 8, 0))
        if number % 500 == 0:
            print(f"acquisition slot {number}", flush=True)
    write_case(folder, "acquisition", uws, slots)


if __name__ == "__main__":
    main()
