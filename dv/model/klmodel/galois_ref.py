"""Codewords and syndromes through galois, independent of the model's own field and encoder."""

import galois
import numpy as np

GF = galois.GF(2**6, irreducible_poly="x^6+x+1")

_generators = {}


def parity_map(code):
    """P with parity = P @ info, from H = [H_u | H_p] solved over GF(64)."""
    key = (code.name, code.z, code.nb, code.mb, tuple(code.entries))
    if key not in _generators:
        h = GF(code.H())
        h_info = h[:, : code.k]
        h_parity = h[:, code.k :]
        _generators[key] = np.linalg.inv(h_parity) @ h_info
    return _generators[key]


def codewords(code, info):
    """Codewords (frames, N) for information words (frames, K); the shortened symbols must be 0."""
    info = np.atleast_2d(np.asarray(info, dtype=np.int64))
    parity = (parity_map(code) @ GF(info.T)).T
    return np.concatenate([info, np.asarray(parity, dtype=np.int64)], axis=1)


def random_codewords(code, frames, rng):
    info = rng.integers(0, 64, (frames, code.k))
    info[:, code.k - code.shorten : code.k] = 0
    return codewords(code, info)


def syndrome(code, words):
    words = np.atleast_2d(np.asarray(words, dtype=np.int64))
    return np.asarray(GF(code.H()) @ GF(words.T), dtype=np.int64).T


def syndrome_weight(code, words):
    return np.count_nonzero(syndrome(code, words), axis=1)
