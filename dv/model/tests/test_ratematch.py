"""Circular buffer, repetition, saturation and packing of the rate matcher."""

import numpy as np
import pytest

from klmodel import code as codes
from klmodel import ratematch
from klmodel.encoder import encode

NAMES = ["n192_r12", "n384_r13", "n384_r56"]


@pytest.fixture(params=NAMES)
def code(request):
    return codes.load(request.param)


def llr_byte(value, high_bits=0):
    return (value & 0x3F) | (high_bits << 6)


def test_buffer_skips_punctured_and_shortened(code):
    bits = ratematch.buffer_bits(code)
    assert len(bits) == code.buf_len == len(set(bits.tolist()))
    symbols = bits // 6
    assert not np.any(code.punctured_mask()[symbols])
    assert not np.any(code.shortened_mask()[symbols])
    assert np.all(np.diff(bits) > 0)
    assert bits[0] == 6 * code.punct


def test_tx_reads_circular_buffer(code):
    rng = np.random.default_rng(11)
    word = encode(code, rng.integers(0, 64, size=code.info_symbols))
    bits = ratematch.symbols_to_bits(word)
    for rv in range(4):
        e_bits = 2 * code.buf_len + 5
        sent = ratematch.unpack_bits(ratematch.tx(code, rv, e_bits, word), e_bits)
        for j in (0, 1, code.buf_len - 1, code.buf_len, e_bits - 1):
            p = (code.k0[rv] + j) % code.buf_len
            assert sent[j] == bits[ratematch.buffer_bits(code)[p]]


def test_packing_is_lsb_first_with_zero_padding():
    bits = np.array([1, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0, 1, 1])
    data = ratematch.pack_bits(bits)
    assert data == bytes([0x01, 0x1B])
    symbols = np.array([0x3F, 0x01, 0x20])
    assert ratematch.pack_symbols(symbols) == bytes([0x7F, 0x00, 0x02])
    assert np.array_equal(ratematch.unpack_symbols(bytes([0x7F, 0x00, 0x02]), 3), symbols)


def test_rx_places_and_sign_extends(code):
    e_bits = code.buf_len
    values = np.resize(np.array([5, -7, 31, -32, 0, 1]), e_bits)
    data = bytes(llr_byte(int(value), high_bits=3) for value in values)
    staging = ratematch.rx(code, 1, data)
    where = ratematch.positions(code, 1, e_bits)
    assert np.array_equal(staging[where], values)


def test_rx_saturates_after_every_addition():
    code = codes.load("n192_r12")
    length = code.buf_len
    laps = [31, 31, 31, 31, 31, -31]
    data = b"".join(bytes([llr_byte(value)]) * length for value in laps)
    staging = ratematch.rx(code, 0, data)
    # 31 * 5 clamps to 127 before the last -31, so the result is 96, not 124
    assert np.all(staging == 96)
    negative = ratematch.rx(code, 0, bytes([llr_byte(-32)]) * (5 * length))
    assert np.all(negative == -127)


def test_rx_leaves_unsent_positions_at_zero():
    code = codes.load("n384_r13")
    staging = ratematch.rx(code, 2, bytes([llr_byte(9)]) * 100)
    where = ratematch.positions(code, 2, 100)
    assert np.all(staging[where] == 9)
    assert np.count_nonzero(staging) == 100


def test_rx_accumulates_onto_given_staging():
    code = codes.load("n192_r12")
    first = ratematch.rx(code, 0, bytes([llr_byte(20)]) * code.buf_len)
    second = ratematch.rx(code, 0, bytes([llr_byte(30)]) * code.buf_len, staging=first)
    assert np.all(first == 20) and np.all(second == 50)


def test_to_soft_zeroes_punctured_and_shortened(code):
    slot = np.arange(code.buf_len) % 255 - 127
    soft = ratematch.to_soft(code, slot)
    assert soft.shape == (code.n, 6)
    assert not np.any(soft[code.punctured_mask()])
    assert not np.any(soft[code.shortened_mask()])
    assert np.array_equal(soft.reshape(-1)[ratematch.buffer_bits(code)], slot)


def test_noise_free_round_trip(code):
    rng = np.random.default_rng(5)
    word = encode(code, rng.integers(0, 64, size=code.info_symbols))
    e_bits = code.buf_len
    sent = ratematch.unpack_bits(ratematch.tx(code, 0, e_bits, word), e_bits)
    data = bytes(llr_byte(-20 if bit else 20) for bit in sent)
    soft = ratematch.to_soft(code, ratematch.rx(code, 0, data))
    hard = ratematch.bits_to_symbols((soft < 0).reshape(-1))
    sent_symbols = ~(code.punctured_mask() | code.shortened_mask())
    assert np.array_equal(hard[sent_symbols], word[sent_symbols])
