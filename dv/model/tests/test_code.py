import numpy as np
import pytest
from py3gpp import nrRateMatchLDPC

from pbd_model import code

CRC24A = 0x1864CFB


def crc24a_reference(bits):
    """Bitwise CRC24A long division, written from the generator polynomial."""
    register = 0
    for bit in list(bits) + [0] * 24:
        register = (register << 1) | int(bit)
        if register & (1 << 24):
            register ^= CRC24A
    return [(register >> (23 - index)) & 1 for index in range(24)]


@pytest.mark.parametrize("length", [24, 100, 1896])
def test_crc_matches_bitwise_reference(length):
    rng = np.random.default_rng(length)
    payload = rng.integers(0, 2, length)
    block = code.crc24a_attach(payload)
    assert list(block[:length]) == list(payload)
    assert list(block[length:]) == crc24a_reference(payload)
    assert code.crc24a_ok(block)
    block[3] ^= 1
    assert not code.crc24a_ok(block)


@pytest.mark.parametrize(
    "payload_bits, kb, zc",
    [(24, 6, 8), (168, 6, 32), (169, 8, 26), (560 - 24, 8, 72), (561 - 24, 9, 64), (640 - 24, 9, 72), (617, 10, 72), (1896, 10, 192)],
)
def test_lifting_size(payload_bits, kb, zc):
    params = code.code_params(payload_bits, 4000, 2)
    assert (params.kb, params.zc) == (kb, zc)
    assert params.k == 10 * zc and params.n == 50 * zc


def test_rate_limit():
    assert code.code_params(400, 236, 2).valid
    assert not code.code_params(400, 235, 2).valid
    assert not code.code_params(23, 400, 2).valid
    assert not code.code_params(1897, 4000, 2).valid


@pytest.mark.parametrize("payload_bits, data_symbols, bits_per_symbol", [(24, 60, 2), (400, 412, 2), (1000, 300, 4), (700, 500, 3), (1896, 5000, 2)])
def test_codeword_satisfies_every_check(payload_bits, data_symbols, bits_per_symbol):
    params = code.code_params(payload_bits, data_symbols, bits_per_symbol)
    rng = np.random.default_rng(payload_bits)
    block, codeword, bits = code.encode_payload(rng.integers(0, 2, payload_bits), params)
    assert code.syndrome_ok(block, codeword, params)
    assert np.count_nonzero(codeword == -1) == params.filler
    assert len(bits) == params.e
    corrupted = codeword.copy()
    corrupted[params.k - 2 * params.zc + 5] ^= 1
    assert not code.syndrome_ok(block, corrupted, params)


@pytest.mark.parametrize("bits_per_symbol, modulation", [(2, "QPSK"), (4, "16QAM")])
@pytest.mark.parametrize("payload_bits, data_symbols", [(700, 800), (1896, 5000), (1000, 600)])
def test_rate_match_matches_py3gpp(bits_per_symbol, modulation, payload_bits, data_symbols):
    params = code.code_params(payload_bits, data_symbols, bits_per_symbol)
    rng = np.random.default_rng(7)
    _, codeword, bits = code.encode_payload(rng.integers(0, 2, payload_bits), params)
    reference = nrRateMatchLDPC(codeword[:, None].astype(int), params.e, 0, modulation, 1)
    assert np.array_equal(bits, reference)


def test_three_row_interleaver():
    values = np.arange(12)
    interleaved = code.interleave(values, 3)
    assert list(interleaved[:6]) == [0, 4, 8, 1, 5, 9]
    assert np.array_equal(code.deinterleave(interleaved, 3), values)


@pytest.mark.parametrize("bits_per_symbol", [2, 3, 4])
def test_float_decoder_recovers_noisy_codeword(bits_per_symbol):
    params = code.code_params(800, 1000 // bits_per_symbol * 2, bits_per_symbol)
    rng = np.random.default_rng(bits_per_symbol)
    payload = rng.integers(0, 2, 800)
    _, _, bits = code.encode_payload(payload, params)
    llrs = 4.0 * (1 - 2 * bits.astype(float)) + rng.normal(0, 2.0, len(bits))
    block, ok, _ = code.decode_float(llrs, params)
    assert ok and np.array_equal(block[:800], payload)


def test_payload_bytes_msb_first():
    assert code.payload_bytes([1, 0, 0, 0, 0, 0, 0, 0, 1]) == bytes([0x80, 0x80])
