"""Frames, LLR bytes and buffer placement for the top-level tests."""

import numpy as np

from klmodel import channel, qam, ratematch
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


# symbol costs of 64-QAM
def sent_labels(code, rv, e_symbols, codeword):
    """Labels of the first E symbols of a redundancy version, bit i of label j being sent bit 6 j + i."""
    return qam.labels_from_bits(sent_bits(code, rv, 6 * e_symbols, codeword))


def cost_bytes(costs):
    return ratematch.pack_costs(np.clip(np.asarray(costs), 0, ratematch.COST_LIMIT))


def noisy_costs(labels, esn0_db, rng):
    received = qam.awgn(qam.modulate(labels), esn0_db, rng)
    return qam.symbol_costs(received, esn0_db)


def qam_frame(code, rv, e_symbols, esn0_db, rng):
    """A random codeword sent as E 64-QAM symbols of one redundancy version, and its cost bytes."""
    info = random_info(code, rng)
    codeword = encode(code, info)
    labels = sent_labels(code, rv, e_symbols, codeword)
    return info, codeword, cost_bytes(noisy_costs(labels, esn0_db, rng))


def noiseless_cost_bytes(labels):
    return cost_bytes(qam.noiseless_costs(labels))
