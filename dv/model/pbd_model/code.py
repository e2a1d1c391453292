"""NR LDPC base graph 2 subset: CRC, encoding, rate matching and the float decoder."""

import math
from dataclasses import dataclass

import numpy as np
from py3gpp import nrCRCDecode, nrCRCEncode, nrLDPCDecode
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph

from . import spec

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
LIFTING_SIZES = sorted(z for row in LIFTING_SETS for z in row)

LLR_FILLER = 1.0e3


@dataclass(frozen=True)
class CodeParams:
    payload_bits: int
    data_symbols: int
    bits_per_symbol: int
    k_prime: int
    kb: int
    zc: int
    k: int
    filler: int
    n: int
    e: int
    rows: int
    valid: bool

    @property
    def rate(self):
        return self.k_prime / self.e


def code_params(payload_bits, data_symbols, bits_per_symbol):
    """Derive the code parameters of one burst, or mark it invalid."""
    k_prime = payload_bits + spec.CRC_BITS
    if k_prime > 640:
        kb = 10
    elif k_prime > 560:
        kb = 9
    elif k_prime > 192:
        kb = 8
    else:
        kb = 6
    zc = next((z for z in LIFTING_SIZES if kb * z >= k_prime), None)
    e = data_symbols * bits_per_symbol
    valid = (
        spec.PAYLOAD_BITS_MIN <= payload_bits <= spec.PAYLOAD_BITS_MAX
        and zc is not None
        and zc <= spec.ZC_MAX
        and 10 * k_prime <= 9 * e
    )
    if zc is None:
        zc = 0
    k = 10 * zc
    filler = k - k_prime
    n = 50 * zc
    if zc:
        last_column = 2 + math.ceil(min(e + filler, n) / zc) - 1
    else:
        last_column = 0
    rows = max(4, last_column - 9)
    return CodeParams(
        payload_bits, data_symbols, bits_per_symbol, k_prime, kb, zc, k, filler, n, e, rows, valid
    )


def crc24a_attach(payload):
    """Append CRC24A with py3gpp."""
    payload = np.asarray(payload, dtype=int)
    return nrCRCEncode(payload, "24A")[:, 0].astype(np.int8)


def crc24a_ok(block):
    """Check a K' block with py3gpp."""
    block = np.asarray(block, dtype=int)
    _, error = nrCRCDecode(block, "24A")
    return int(np.asarray(error).ravel()[0]) == 0


def lifting_set(zc):
    return next(index for index, row in enumerate(LIFTING_SETS) if zc in row)


def base_graph(zc):
    """Base graph 2 shift table of the lifting set of Zc, -1 for empty circulants."""
    return _load_basegraph(lifting_set(zc), 2).astype(int)


def ldpc_encode(block, params):
    """Encode K' bits into the N-bit codeword, filler positions marked -1.

    py3gpp's nrLDPCEncode takes Kb as the number of information columns and picks the
    lifting set from Kb, which is wrong for base graph 2 below K = 640. Its row-by-row
    encoder is therefore called with the base graph of the correct set.
    """
    zc = params.zc
    message = np.concatenate([block.astype(int), np.zeros(params.filler, dtype=int)])
    codeword = _encode_thangaraj(base_graph(zc), zc, message).astype(np.int8)
    codeword[params.k_prime : params.k] = -1
    return codeword[2 * zc :]


def syndrome_ok(block, codeword, params):
    """Check every parity row of the lifted base graph on the unpunctured codeword."""
    zc = params.zc
    full = np.concatenate([block[: 2 * zc].astype(int), codeword.astype(int)])
    full[full < 0] = 0
    graph = base_graph(zc)
    for row in range(graph.shape[0]):
        check = np.zeros(zc, dtype=int)
        for column in np.nonzero(graph[row] >= 0)[0]:
            check ^= np.roll(full[column * zc : (column + 1) * zc], -(graph[row, column] % zc))
        if check.any():
            return False
    return True


def bit_select(codeword, e):
    """Select E bits from the circular buffer with k0 = 0, skipping fillers."""
    kept = codeword[codeword != -1]
    return np.resize(kept, e)


def interleave(selected, bits_per_symbol):
    """Bit interleaver with Qm rows: e-position i*E/Qm + j goes to bit i of symbol j."""
    columns = len(selected) // bits_per_symbol
    return selected.reshape(bits_per_symbol, columns).T.ravel()


def deinterleave(values, bits_per_symbol):
    columns = len(values) // bits_per_symbol
    return np.asarray(values).reshape(columns, bits_per_symbol).T.ravel()


def rate_match(codeword, params):
    return interleave(bit_select(codeword, params.e), params.bits_per_symbol)


def encode_payload(payload, params):
    """Return (K' block, codeword, transmitted bits) for one payload."""
    block = crc24a_attach(payload)
    codeword = ldpc_encode(block, params)
    return block, codeword, rate_match(codeword, params)


def rate_recover(llrs, params):
    """Accumulate received LLRs (positive for bit 0) into codeword positions."""
    selected = deinterleave(llrs, params.bits_per_symbol)
    info_positions = params.k - 2 * params.zc
    filler_start = params.k_prime - 2 * params.zc
    positions = np.arange(params.n)
    is_filler = (positions >= filler_start) & (positions < info_positions)
    kept = positions[~is_filler]
    buffer = np.zeros(params.n)
    index = np.resize(kept, params.e)
    np.add.at(buffer, index, selected)
    buffer[is_filler] = LLR_FILLER
    return buffer


def decode_float(llrs, params, iterations=spec.MAX_ITERATIONS):
    """Floating-point layered decoder of py3gpp; returns (K' bits, CRC ok, iterations).

    The decoder derives the lifting set from 52*Zc and is right only for Zc >= 13.
    """
    if params.zc < 13:
        raise ValueError("float decoder needs Zc >= 13")
    buffer = rate_recover(llrs, params)
    decoded, used = nrLDPCDecode(buffer[:, None], 2, iterations)
    block = decoded[: params.k_prime, 0].astype(int)
    return block, crc24a_ok(block), int(used)


def payload_bytes(payload):
    """Pack payload bits a_0 first into bytes, a_0 in bit 7 of byte 0."""
    bits = np.asarray(payload, dtype=np.uint8)
    padded = np.concatenate([bits, np.zeros((-len(bits)) % 8, dtype=np.uint8)])
    return np.packbits(padded).tobytes()


def data_symbols_for_rate(payload_bits, code_rate, bits_per_symbol):
    """Smallest data symbol count whose code rate does not exceed the target."""
    k_prime = payload_bits + spec.CRC_BITS
    return math.ceil(k_prime / (code_rate * bits_per_symbol))
