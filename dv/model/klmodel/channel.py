"""BPSK over AWGN and the 6-bit input LLR quantizer."""

import numpy as np

from . import gf

# Input LLR steps per unit of channel LLR. We use 2 so that the 6-bit input
# clips at |LLR| = 15.5, above the operating point of the rate-5/6 code, while
# on the rate-1/2 code scales 2, 3 and 4 give the same frame error rate.
SCALE = 2.0
LLR_IN_MIN = -32
LLR_IN_MAX = 31


def symbol_bits(symbols):
    return (np.asarray(symbols)[..., None] >> np.arange(gf.BITS)) & 1


def rate(code, e_bits=None):
    """Information bits per sent bit, for a plain frame or E rate-matched bits."""
    sent = code.buf_len if e_bits is None else e_bits
    return 6 * code.info_symbols / sent


def sigma(ebn0_db, code_rate):
    return np.sqrt(1.0 / (2.0 * code_rate * 10.0 ** (ebn0_db / 10.0)))


def awgn_llr(bits, ebn0_db, code_rate, rng):
    """Channel LLRs (positive favours 0) of BPSK bits, 0 -> +1, at Eb/N0 in dB."""
    noise = sigma(ebn0_db, code_rate)
    received = 1.0 - 2.0 * np.asarray(bits) + noise * rng.standard_normal(np.shape(bits))
    return 2.0 * received / noise**2


def transmit(symbols, ebn0_db, code_rate, rng):
    """Float bit LLRs (frames, N, 6) of codewords sent whole."""
    return awgn_llr(symbol_bits(symbols), ebn0_db, code_rate, rng)


def quantize(llr, scale=SCALE):
    return np.clip(np.rint(np.asarray(llr) * scale), LLR_IN_MIN, LLR_IN_MAX).astype(np.int64)


def plain_soft(code, q_llr):
    """Soft LLRs of a frame sent once without rate matching, unsent symbols at 0."""
    soft = np.array(q_llr, dtype=np.int64)
    soft[..., code.punctured_mask() | code.shortened_mask(), :] = 0
    return soft
