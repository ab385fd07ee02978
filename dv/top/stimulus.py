"""Frames, LLR bytes and buffer placement for the top-level tests."""

import numpy as np

from klmodel import channel, ratematch
from klmodel.encoder import encode


def random_info(code, rng):
    return rng.integers(0, 64, size=code.info_symbols)


def sent_bits(code, rv, e_bits, codeword):
    return ratematch.unpack_bits(ratematch.tx(code, rv, e_bits, codeword), e_bits)


def llr_bytes(values, rng=None):
    """6-bit LLRs in bits 5:0, with random bits 7:6 that the block must ignore."""
    values = np.asarray(values, dtype=np.int64)
    high = rng.integers(0, 4, size=len(values)) << 6 if rng is not None else 0
    return bytes(((values & 0x3F) | high).astype(np.uint8))


def awgn_llrs(bits, ebn0_db, rate, rng):
    return channel.quantize(channel.awgn_llr(bits, ebn0_db, rate, rng))


def noise_free_llrs(bits, magnitude=channel.LLR_IN_MAX):
    return np.where(np.asarray(bits) == 0, magnitude, -magnitude)


def frame(code, rv, e_bits, ebn0_db, rng):
    """A random codeword sent on one redundancy version, and its LLR bytes."""
    info = random_info(code, rng)
    codeword = encode(code, info)
    bits = sent_bits(code, rv, e_bits, codeword)
    return info, codeword, llr_bytes(awgn_llrs(bits, ebn0_db, channel.rate(code, e_bits), rng), rng)


class Layout:
    """Bump allocator for buffers in the 64-bit address space, with odd offsets on request."""

    def __init__(self, base, rng):
        self.next = base
        self.rng = rng

    def take(self, length, align=1, unaligned=False):
        address = -(-self.next // align) * align
        if unaligned:
            address += int(self.rng.integers(1, 16))
        self.next = address + length + 64
        return address

    def skip_to(self, address):
        self.next = max(self.next, address)
