"""Write CRC24A test cases for the output unit testbench."""

import os
import sys

import numpy as np
from py3gpp import nrCRCDecode, nrCRCEncode

LANES = 192
COLUMNS = 10
PAYLOAD_BYTES_MAX = 240
SEED = 20261220


def lifting_sizes():
    sizes = set()
    for base in (2, 3, 5, 7, 9, 11, 13, 15):
        size = base
        while size <= LANES:
            sizes.add(size)
            size *= 2
    return sorted(sizes)


def code_size(kprime):
    if kprime > 640:
        kb = 10
    elif kprime > 560:
        kb = 9
    elif kprime > 192:
        kb = 8
    else:
        kb = 6
    zc = min(z for z in lifting_sizes() if kb * z >= kprime)
    return zc


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = np.random.default_rng(SEED)
    sizes = [24, 25, 168, 169, 536, 537, 616, 617, 1000, 1895, 1896]
    sizes += [int(a) for a in rng.integers(24, 1897, size=53)]
    lines = [str(2 * len(sizes))]
    for payload_bits in sizes:
        payload = rng.integers(0, 2, size=(payload_bits, 1))
        block = nrCRCEncode(payload, "24A")[:, 0].astype(np.int64)
        kprime = payload_bits + 24
        zc = code_size(kprime)
        for corrupt in (False, True):
            bits = block.copy()
            if corrupt:
                bits[int(rng.integers(0, kprime))] ^= 1
            _, error = nrCRCDecode(bits.reshape(-1, 1), "24A")
            crc_ok = int(np.asarray(error).ravel()[0]) == 0
            # Fill lanes past Zc and filler positions with noise, which the checker must ignore
            grid = rng.integers(0, 2, size=(COLUMNS, LANES))
            flat = grid[:, :zc].reshape(-1)
            flat[:kprime] = bits
            grid[:, :zc] = flat.reshape(COLUMNS, zc)
            lines.append(f"{payload_bits} {zc} {kprime} {int(crc_ok)}")
            for column in range(COLUMNS):
                value = 0
                for lane in range(LANES):
                    value |= int(grid[column, lane]) << lane
                lines.append(f"{value:048x}")
            packed = np.packbits(np.concatenate([bits[:payload_bits],
                                                 np.zeros((-payload_bits) % 8, dtype=np.int64)]))
            value = 0
            for index, byte in enumerate(packed):
                value |= int(byte) << (8 * index)
            lines.append(f"{value:0{2 * PAYLOAD_BYTES_MAX}x}")
    with open(os.path.join(folder, "cases.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"prepare: wrote {2 * len(sizes)} CRC24A cases to {folder}/cases.txt")


if __name__ == "__main__":
    main()
