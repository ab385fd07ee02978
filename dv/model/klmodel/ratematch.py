"""Circular-buffer rate matching, receive accumulation, and the soft LLRs and symbol costs of the decoder."""

import numpy as np

from . import gf

LLR_LIMIT = 127
MAX_E = 9216
MAX_COST_E = 1536
COST_LIMIT = 255
COST_BYTES = gf.SIZE


def buffer_bits(code):
    """Codeword bit held at each circular-buffer position."""
    position = np.arange(code.buf_len)
    first = 6 * code.punct
    info_bits = 6 * (code.info_symbols - code.punct)
    return np.where(position < info_bits, first + position, first + 6 * code.shorten + position)


def buffer_symbols(code):
    """Codeword symbol held at each buffer symbol, bits 6m to 6m + 5 of the bit buffer."""
    return buffer_bits(code)[:: gf.BITS] // gf.BITS


def aligned(code, rv):
    """Whether a redundancy version starts on a symbol, as CODE_ALIGN says."""
    return code.k0[rv] % gf.BITS == 0


def positions(code, rv, e_bits):
    if not 0 <= rv < 4:
        raise ValueError(f"redundancy version {rv} out of range")
    return (code.k0[rv] + np.arange(e_bits)) % code.buf_len


def symbols_to_bits(symbols):
    symbols = np.asarray(symbols, dtype=np.int64)
    return ((symbols[:, None] >> np.arange(gf.BITS)) & 1).reshape(-1)


def bits_to_symbols(bits):
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, gf.BITS)
    return (bits << np.arange(gf.BITS)).sum(axis=1)


def pack_bits(bits):
    """LSB-first packing, unused high bits of the last byte at 0."""
    bits = np.asarray(bits, dtype=np.uint8)
    return np.packbits(bits, bitorder="little").tobytes()


def unpack_bits(data, count):
    array = np.frombuffer(bytes(data), dtype=np.uint8)
    return np.unpackbits(array, bitorder="little")[:count].astype(np.int64)


def pack_symbols(symbols):
    return pack_bits(symbols_to_bits(symbols))


def unpack_symbols(data, count):
    return bits_to_symbols(unpack_bits(data, gf.BITS * count))


def packed_length(bit_count):
    return (bit_count + 7) // 8


def tx(code, rv, e_bits, codeword):
    """Packed rate-matched output bytes of one redundancy version."""
    bits = symbols_to_bits(codeword)
    sent = bits[buffer_bits(code)][positions(code, rv, e_bits)]
    return pack_bits(sent)


def llr_values(llr_bytes):
    """Sign-extended 6-bit LLRs from bits 5:0 of each input byte."""
    raw = np.frombuffer(bytes(llr_bytes), dtype=np.uint8).astype(np.int64) & 0x3F
    return np.where(raw >= 32, raw - 64, raw)


def saturate(values):
    return np.clip(values, -LLR_LIMIT, LLR_LIMIT)


def rx(code, rv, llr_bytes, staging=None):
    """Accumulate one redundancy version into a staging buffer of L positions."""
    values = llr_values(llr_bytes)
    length = code.buf_len
    staging = np.zeros(length, dtype=np.int64) if staging is None else np.array(staging, dtype=np.int64)
    where = positions(code, rv, len(values))

    # one lap of the buffer at a time keeps the saturation order of the hardware
    for start in range(0, len(values), length):
        lap = slice(start, start + length)
        staging[where[lap]] = saturate(staging[where[lap]] + values[lap])
    return staging


def to_soft(code, slot_values):
    """(N, 6) soft LLRs, with punctured and shortened bits at 0."""
    soft = np.zeros(6 * code.n, dtype=np.int64)
    soft[buffer_bits(code)] = np.asarray(slot_values, dtype=np.int64)[: code.buf_len]
    return soft.reshape(code.n, 6)


def pack_costs(costs):
    """Input bytes of a symbol-cost job from costs (E, 64), 0 to 255."""
    costs = np.asarray(costs)
    if costs.ndim != 2 or costs.shape[1] != COST_BYTES or np.any((costs < 0) | (costs > COST_LIMIT)):
        raise ValueError("symbol costs are (E, 64) integers in 0..255")
    return costs.astype(np.uint8).tobytes()


def rx_costs(code, rv, cost_bytes):
    """(N, 64) intrinsic costs of a symbol-cost job from its 64 E input bytes.

    Repeats add label by label and saturate at 255. Every symbol that nothing
    lands on, punctured and shortened ones among them, keeps all 64 costs at 0.
    """
    if not 0 <= rv < 4:
        raise ValueError(f"redundancy version {rv} out of range")
    if not aligned(code, rv):
        raise ValueError(f"k0[{rv}] = {code.k0[rv]} is not a multiple of 6")
    data = np.frombuffer(bytes(cost_bytes), dtype=np.uint8)
    if data.size % COST_BYTES:
        raise ValueError("symbol costs come in groups of 64 bytes")
    received = data.reshape(-1, COST_BYTES).astype(np.int64)

    length = code.n - code.punct - code.shorten
    start = code.k0[rv] // gf.BITS
    target = buffer_symbols(code)[(start + np.arange(len(received))) % length]

    # unsigned sums saturate the same whatever the order of the adds
    costs = np.zeros((code.n, COST_BYTES), dtype=np.int64)
    np.add.at(costs, target, received)
    return np.minimum(costs, COST_LIMIT)
