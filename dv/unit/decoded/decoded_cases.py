"""Decoded-bank walks and their expected segment bits."""

import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "demap"))
sys.path.insert(0, str(HERE.parents[1] / "model"))
import demap_model  # noqa: E402
from pbd_model import code  # noqa: E402

LANES = 192
COLUMNS = 50
QM_MAX = 4
SEGMENT = 32
SEGMENTS_MAX = 32
LIFTING = [z for z in code.LIFTING_SIZES if z <= 192]
SMALL = [z for z in LIFTING if z <= 11]
LARGE = [z for z in LIFTING if z >= 96]


def filler_start_of(rng, zc, mode):
    """First filler position in the buffer, or 8 Zc when the code has no filler."""
    if mode == "none":
        return 8 * zc
    if mode == "column":
        return zc * int(rng.integers(1, 8))
    if mode == "short":
        return int(rng.integers(1, min(SEGMENT, 8 * zc)))
    while True:
        start = int(rng.integers(1, 8 * zc))
        if start % zc:
            return start


def make_walk(rng, zc, qm, segments, mode, engine, pass_number):
    filler_start = filler_start_of(rng, zc, mode)
    filler = 8 * zc - filler_start
    k_prime = filler_start + 2 * zc
    low = max(1, SEGMENT * (segments - 1) + 1)
    data_symbols = int(rng.integers(low, SEGMENT * segments + 1))
    if segments == SEGMENTS_MAX and rng.random() < 0.5:
        data_symbols = int(rng.integers(1024, 6000))

    # Decoded buffer and the column words that an engine sends for it
    buffer = rng.integers(0, 2, COLUMNS * zc)
    columns = []
    for column in range(COLUMNS):
        word = int(rng.integers(0, 1 << 62)) | int(rng.integers(0, 1 << 62)) << 62
        word |= int(rng.integers(0, 1 << 62)) << 124
        word &= ~((1 << zc) - 1)
        for lane in range(zc):
            word |= int(buffer[column * zc + lane]) << lane
        columns.append(word)

    # Expected bits of every row for 32 data symbols a segment
    starts = demap_model.row_starts(k_prime, zc, filler, data_symbols, qm)
    walk = demap_model.RowWalk(zc, filler_start, filler > 0, starts)
    symbols = SEGMENT * segments
    positions = np.array(walk.positions(symbols))
    bits = buffer[positions]

    # Check the row walk against the bit selection and interleaver of the reference model
    codeword = buffer.copy()
    codeword[filler_start:filler_start + filler] = -1
    checked = min(data_symbols, symbols)
    reference = code.interleave(code.bit_select(codeword, data_symbols * qm), qm)
    reference = reference.reshape(data_symbols, qm)[:checked]
    if not np.array_equal(reference, bits[:checked]):
        sys.exit(f"row walk disagrees with the reference rate matching at Zc {zc}")

    rows = []
    for segment in range(segments):
        words = []
        for row in range(QM_MAX):
            value = 0
            if row < qm:
                for symbol in range(SEGMENT):
                    value |= int(bits[segment * SEGMENT + symbol][row]) << symbol
            words.append(value)
        rows.append(words)

    if filler:
        filler_column, filler_lane = divmod(filler_start, zc)
    else:
        filler_column, filler_lane = int(rng.integers(0, COLUMNS)), int(rng.integers(0, zc))
    places = [divmod(p, zc) for p in starts] + [(0, 0)] * (QM_MAX - qm)
    return dict(engine=engine, pass_number=pass_number, zc=zc, has_filler=int(filler > 0),
                filler_column=filler_column, filler_lane=filler_lane, qm=qm,
                segments=segments, places=places, columns=columns, rows=rows)


class Passes:
    """Pass numbers of both engines, so that each bank gets the parity of its pass."""

    def __init__(self):
        self.next = [0, 0]

    def take(self, engine, bank):
        if self.next[engine] % 2 != bank:
            self.next[engine] += 1
        number = self.next[engine] % 8
        self.next[engine] += 1
        return number


def schedule(rng, count):
    """Engine and bank of each walk. A walk on the bank of the walk before it must wait for its
    pass until that walk has ended, so its last column comes right before its load."""
    places = [(int(rng.integers(0, 2)), int(rng.integers(0, 2)))]
    while len(places) < count:
        engine, bank = places[-1]
        choice = rng.random()
        if choice < 0.4:
            places.append((1 - engine, int(rng.integers(0, 2))))
        elif choice < 0.75:
            places.append((engine, 1 - bank))
        else:
            places.append((engine, bank))
    return places


def build(rng, count, sizes, modes=("none", "column", "lane", "short"), qms=(2, 3, 4),
          segments=None):
    passes = Passes()
    walks = []
    for index, (engine, bank) in enumerate(schedule(rng, count)):
        zc = int(rng.choice(sizes))
        qm = int(rng.choice(qms))
        mode = modes[index % len(modes)]
        if segments is None:
            number = int(rng.integers(1, SEGMENTS_MAX + 1)) if index % 3 else SEGMENTS_MAX
        else:
            number = segments
        walks.append(make_walk(rng, zc, qm, number, mode, engine, passes.take(engine, bank)))
    return walks


def sweep(rng):
    """Every lifting size at Qm 4 and 32 segments with each filler kind."""
    passes = Passes()
    walks = []
    places = schedule(rng, 4 * len(LIFTING))
    for index, zc in enumerate(LIFTING):
        for kind, mode in enumerate(("none", "column", "lane", "short")):
            engine, bank = places[4 * index + kind]
            walks.append(make_walk(rng, zc, QM_MAX, SEGMENTS_MAX, mode, engine,
                                   passes.take(engine, bank)))
    return walks


def write(path, walks):
    with open(path, "w") as out:
        out.write(f"{len(walks)}\n")
        for walk in walks:
            places = " ".join(f"{column} {lane}" for column, lane in walk["places"])
            out.write(f"{walk['engine']} {walk['pass_number']} {walk['zc']} {walk['has_filler']} "
                      f"{walk['filler_column']} {walk['filler_lane']} {walk['qm']} "
                      f"{walk['segments']} {places}\n")
            for word in walk["columns"]:
                out.write(f"{word:048x}\n")
            for words in walk["rows"]:
                out.write(" ".join(f"{word:08x}" for word in words) + "\n")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    cases = {
        "mixed": build(np.random.default_rng(52), 40, LIFTING),
        "small": build(np.random.default_rng(53), 40, SMALL),
        "large": build(np.random.default_rng(54), 24, LARGE),
        "sweep": sweep(np.random.default_rng(55)),
    }
    for name, walks in cases.items():
        print(f"writing {name}: {len(walks)} walks")
        write(out / f"{name}.txt", walks)


if __name__ == "__main__":
    main()
