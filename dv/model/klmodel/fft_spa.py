"""Floating-point sum-product decoder over GF(64), the accuracy reference.

This is the belief propagation of "Optimisation des codes LDPC irréguliers et
algorithmes de décodage des codes LDPC q-aires" (Cances, 2013), section 2.2,
with the check node of section 2.3 as a product of Walsh-Hadamard spectra.
We run it on the same layered schedule as the fixed-point decoder, so the two
can be compared at equal iteration limits.
"""

import numpy as np

from . import gf

Q = gf.SIZE
_BITS = ((np.arange(Q)[:, None] >> np.arange(gf.BITS)) & 1).astype(np.float64)
_HADAMARD = np.array(
    [[(-1) ** bin(a & b).count("1") for b in range(Q)] for a in range(Q)], dtype=np.float64
)
_FLOOR = 1e-300


def channel_probabilities(llr, shorten=None):
    """Symbol probabilities (frames, N, 64) from bit LLRs (positive favours 0)."""
    log_p = -np.asarray(llr, dtype=np.float64) @ _BITS.T
    log_p -= log_p.max(axis=-1, keepdims=True)
    p = np.exp(log_p)
    p /= p.sum(axis=-1, keepdims=True)
    if shorten is not None:
        p[..., shorten, :] = 0.0
        p[..., shorten, 0] = 1.0
    return p


def _normalize(p):
    p = np.maximum(p, _FLOOR)
    return p / p.sum(axis=-1, keepdims=True)


def _extrinsic_products(spectra):
    """Product of the other entries along axis -2, by prefix and suffix products."""
    dc = spectra.shape[-2]
    prefix = np.ones_like(spectra)
    suffix = np.ones_like(spectra)
    for k in range(1, dc):
        prefix[..., k, :] = prefix[..., k - 1, :] * spectra[..., k - 1, :]
        suffix[..., dc - 1 - k, :] = suffix[..., dc - k, :] * spectra[..., dc - k, :]
    return prefix * suffix


def check_node(v2c, coef):
    """Check-to-variable distributions (..., dc, 64) of one row from its variable-to-check ones."""
    symbols = np.arange(Q)
    coef = np.asarray(coef)

    # x h on the way in: U_pc[h a] = U_vp[a]
    to_check = gf.DIV[symbols[None, :], coef[:, None]]
    permuted = np.take_along_axis(v2c, np.broadcast_to(to_check, v2c.shape), axis=-1)

    # convolution as a product of Walsh-Hadamard spectra
    spectra = permuted @ _HADAMARD
    c2v = _extrinsic_products(spectra) @ _HADAMARD / Q

    # / h on the way back: V_pv[a] = V_cp[h a]
    to_var = gf.MUL[symbols[None, :], coef[:, None]]
    c2v = np.take_along_axis(c2v, np.broadcast_to(to_var, c2v.shape), axis=-1)
    return _normalize(c2v)


def decode(code, llr, iter_limit):
    """Layered sum-product; returns decisions (frames, N), iterations and syndrome weights."""
    llr = np.asarray(llr, dtype=np.float64)
    if llr.ndim == 2:
        llr = llr[None]
    return _run(code, channel_probabilities(llr, code.shortened_mask()), iter_limit)


def decode_likelihoods(code, likelihoods, iter_limit):
    """Layered sum-product from symbol probabilities (frames, N, 64), such as exact 64-QAM ones.

    Each VN's row is scaled to sum to 1, and shortened VNs are pinned to 0.
    Unsent VNs should be given equal probabilities.
    """
    p = np.array(likelihoods, dtype=np.float64)
    if p.ndim == 2:
        p = p[None]
    if p.ndim != 3 or p.shape[1:] != (code.n, Q):
        raise ValueError(f"likelihoods must have shape (frames, {code.n}, 64)")
    total = p.sum(axis=-1, keepdims=True)
    if np.any(p < 0) or np.any(total <= 0):
        raise ValueError("likelihoods must be non-negative with a positive sum for every VN")
    p /= total
    shorten = code.shortened_mask()
    p[:, shorten] = 0.0
    p[:, shorten, 0] = 1.0
    return _run(code, p, iter_limit)


def _run(code, p_ch, iter_limit):
    frames = p_ch.shape[0]
    layers = code.layers()
    shorten = code.shortened_mask()
    halves = code.vn_halves()
    messages = np.full((frames, code.slots, Q), 1.0 / Q)

    alive = np.arange(frames)
    decisions = np.zeros((frames, code.n), dtype=np.int64)
    iterations = np.zeros(frames, dtype=np.int64)
    weight = np.zeros(frames, dtype=np.int64)

    for iteration in range(1, iter_limit + 1):
        for layer in layers:
            # a weight-2 column's second other slot repeats its first, so it is masked
            v2c = p_ch[:, layer["vn"]]
            for other, present in zip(np.moveaxis(layer["other_slots"], -1, 0), layer["other_present"].T):
                if present.any():
                    v2c = v2c * np.where(present[:, None], messages[:, other], 1.0)
            messages[:, layer["slot"]] = check_node(_normalize(v2c), layer["coef"])

        posterior = np.log(p_ch + _FLOOR)
        for slot, present in zip(halves["slot"], halves["present"]):
            posterior = posterior + np.where(present[:, None], np.log(messages[:, slot]), 0.0)
        decided = np.argmax(posterior, axis=-1)
        decided[:, shorten] = 0
        syndrome_weight = code.syndrome_weight(decided)

        done = (syndrome_weight == 0) | (iteration == iter_limit)
        finished = alive[done]
        decisions[finished] = decided[done]
        iterations[finished] = iteration
        weight[finished] = syndrome_weight[done]
        keep = ~done
        alive = alive[keep]
        if alive.size == 0:
            break
        p_ch = p_ch[keep]
        messages = messages[keep]

    return decisions, iterations, weight
