"""Systematic encoder for codes with a block dual-diagonal parity part."""

import numpy as np

from . import gf


def parity_coefficients(code):
    parity = code._parity()
    if parity is None:
        raise ValueError(f"{code!r} has no dual-diagonal parity part")
    return parity


def row_sums(code, info):
    """s_i(k) over the information entries of every block row, shape (mb, Z)."""
    z = code.z
    first_parity = code.nb - code.mb
    position = np.arange(z)
    sums = np.zeros((code.mb, z), dtype=np.int64)
    for row, col, shift, coef in code.entries:
        if col < first_parity:
            sums[row] ^= gf.MUL[coef, info[col * z + (position + shift) % z]]
    return sums


def encode(code, info_syms):
    """Codeword of N symbols for K - S information symbols."""
    info_syms = np.asarray(info_syms, dtype=np.int64)
    if info_syms.shape != (code.info_symbols,):
        raise ValueError(f"expected {code.info_symbols} information symbols, got {info_syms.shape}")
    if np.any((info_syms < 0) | (info_syms >= gf.SIZE)):
        raise ValueError("information symbols must be 6-bit values")

    a, b = parity_coefficients(code)
    weights = code.weights
    closing = code.closing
    if closing == 0:
        raise ValueError(f"{code!r} is singular (D = 0)")

    # shortened symbols are zero
    word = np.zeros(code.n, dtype=np.int64)
    word[code.info_index()] = info_syms
    sums = row_sums(code, word)

    # weighted row sum leaves only the last parity column
    mb = code.mb
    total = np.zeros(code.z, dtype=np.int64)
    for row in range(mb):
        total ^= gf.MUL[weights[row], sums[row]]
    parity = np.zeros((mb, code.z), dtype=np.int64)
    parity[mb - 1] = gf.DIV[total, closing]

    # back-substitution
    parity[0] = gf.DIV[sums[0] ^ gf.MUL[b[0], parity[mb - 1]], a[0]]
    for j in range(1, mb - 1):
        parity[j] = gf.DIV[sums[j] ^ gf.MUL[b[j], parity[j - 1]], a[j]]

    word[code.k :] = parity.reshape(-1)
    return word
