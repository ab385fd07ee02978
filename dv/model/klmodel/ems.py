"""Bit-exact EMS arithmetic of the decoder: intrinsic costs, VN messages, ECN, check node, decision."""

import numpy as np

from . import gf

N_M = 16
Q = gf.SIZE
COST_MAX = 255
N_OP = 16

_SYMBOLS = np.arange(Q)
_SYMBOL_BITS = (_SYMBOLS[:, None] >> np.arange(gf.BITS)) & 1

# bubble paths, each closed by an out-of-race sentinel
_PATHS = [
    [(0, j) for j in range(16)],
    [(i, 0) for i in range(1, 16)],
    [(1, j) for j in range(1, 16)],
    [(i, 1) for i in range(2, 16)],
]
_PATH_STEPS = 17
_PATH_I_FLAT = np.zeros(4 * _PATH_STEPS, dtype=np.int64)
_PATH_J_FLAT = np.zeros(4 * _PATH_STEPS, dtype=np.int64)
_PATH_END_FLAT = np.ones(4 * _PATH_STEPS, dtype=bool)
for _bubble, _path in enumerate(_PATHS):
    _at = _bubble * _PATH_STEPS
    _PATH_I_FLAT[_at : _at + len(_path)] = [i for i, _ in _path]
    _PATH_J_FLAT[_at : _at + len(_path)] = [j for _, j in _path]
    _PATH_END_FLAT[_at : _at + len(_path)] = False
del _bubble, _path, _at

# above any candidate cost, so a bubble at the end of its path is never taken
_OUT_OF_RACE = 1023

_SHORT_SYM = np.arange(N_M)
_SHORT_COST = np.full(N_M, COST_MAX)
_SHORT_COST[0] = 0


def intrinsic(llr):
    llr = np.asarray(llr)
    magnitude = np.abs(llr).astype(np.int32)
    hard = ((llr < 0).astype(np.int64) << np.arange(gf.BITS)).sum(-1)

    # cost of a ^ hard, then reorder to cost of a
    flipped = magnitude @ _SYMBOL_BITS.T.astype(np.int32)
    order = _SYMBOLS ^ hard[..., None]
    cost = np.take_along_axis(flipped, order, axis=-1)
    return np.minimum(cost, COST_MAX)


def missing_cost(cost, found, offset):
    last = np.take_along_axis(cost, np.asarray(found)[..., None] - 1, axis=-1)[..., 0]
    return np.minimum(last + offset, COST_MAX)


def message_costs(sym, cost, found, offset, uniform=False):
    sym = np.asarray(sym)
    cost = np.asarray(cost)
    missing = missing_cost(cost, np.asarray(found), offset)
    costs = np.empty(sym.shape[:-1] + (Q,), dtype=np.int64)
    costs[...] = missing[..., None]
    lists = sym.reshape(-1, N_M) + (np.arange(sym.size // N_M) * Q)[:, None]
    costs.ravel()[lists] = cost.reshape(-1, N_M)
    uniform = np.asarray(uniform)
    if uniform.any():
        costs[np.broadcast_to(uniform, costs.shape[:-1])] = 0
    return costs


def _truncate(costs):
    key = costs * Q + _SYMBOLS
    best = np.sort(np.partition(key, N_M - 1, axis=-1)[..., :N_M], axis=-1)
    sym = best & (Q - 1)
    cost = best >> gf.BITS
    return sym, cost - cost[..., :1]


def vn_message(icost, other_sym, other_cost, other_found, uniform, shorten, offset, second=None):
    """V->C message from the intrinsic costs and the other edges' messages.

    second is the (sym, cost, found, uniform) of a weight-3 column's second
    other message. The sum saturates once, after every term is added.
    """
    costs = np.asarray(icost) + message_costs(other_sym, other_cost, other_found, offset, uniform)
    if second is not None:
        costs = costs + message_costs(*second[:3], offset, second[3])
    sym, cost = _truncate(np.minimum(costs, COST_MAX))

    shorten = np.asarray(shorten)[..., None]
    sym = np.where(shorten, _SHORT_SYM, sym)
    cost = np.where(shorten, _SHORT_COST, cost)
    found = np.full(sym.shape[:-1], N_M, dtype=np.int64)
    return sym, cost, found


def _ecn_flat(u_sym, u_cost, v_sym, v_cost, offset):
    batch = u_sym.shape[0]
    rows = np.arange(batch)
    base = rows * N_M
    u_sym, u_cost, v_sym, v_cost = (part.ravel() for part in (u_sym, u_cost, v_sym, v_cost))

    def candidate_cost(table):
        cost = np.minimum(u_cost[base + _PATH_I_FLAT[table]] + v_cost[base + _PATH_J_FLAT[table]], COST_MAX)
        return np.where(_PATH_END_FLAT[table], _OUT_OF_RACE, cost)

    # race keys cost * 4 + bubble, so the minimum key breaks ties to the lower bubble
    keys = np.empty((4, batch), dtype=np.int64)
    for bubble in range(4):
        keys[bubble] = candidate_cost(np.full(batch, bubble * _PATH_STEPS)) * 4 + bubble
    step = np.zeros(4 * batch, dtype=np.int64)
    seen = np.zeros(batch, dtype=np.int64)

    # slot 16 takes the writes of dropped candidates once the list is full
    out_sym = np.zeros((batch, N_M + 1), dtype=np.int64)
    out_cost = np.zeros((batch, N_M + 1), dtype=np.int64)
    found = np.zeros(batch, dtype=np.int64)

    for _ in range(N_OP):
        best = np.minimum(np.minimum(keys[0], keys[1]), np.minimum(keys[2], keys[3]))
        bubble = best & 3
        lane = bubble * batch + rows
        table = bubble * _PATH_STEPS + step[lane]
        sym = u_sym[base + _PATH_I_FLAT[table]] ^ v_sym[base + _PATH_J_FLAT[table]]

        bit = np.left_shift(np.int64(1), sym.astype(np.int64))
        fresh = (seen & bit) == 0
        seen |= bit
        target = rows * (N_M + 1) + found
        out_sym.ravel()[target] = sym
        out_cost.ravel()[target] = best >> 2
        found += fresh

        step[lane] += 1
        keys.ravel()[lane] = candidate_cost(table + 1) * 4 + bubble

    out_sym = out_sym[:, :N_M]
    out_cost = out_cost[:, :N_M]

    # fillers
    # With F symbols found, at least 16 - F symbols below 16 are unused, so the
    # fillers never reach past symbol 15.
    short = np.flatnonzero(found < N_M)
    if short.size:
        unused = ((seen[short, None] >> np.arange(N_M)) & 1) == 0
        filler_slot = found[short, None] + np.cumsum(unused, axis=1) - 1
        row_pick, sym_pick = np.nonzero(unused & (filler_slot < N_M))
        missing = missing_cost(out_cost[short], found[short], np.broadcast_to(offset, (batch,))[short])
        out_sym[short[row_pick], filler_slot[row_pick, sym_pick]] = sym_pick
        out_cost[short[row_pick], filler_slot[row_pick, sym_pick]] = missing[row_pick]
    return out_sym, out_cost, found


def ecn(u_sym, u_cost, v_sym, v_cost, offset):
    u_sym, u_cost, v_sym, v_cost = np.broadcast_arrays(
        np.asarray(u_sym), np.asarray(u_cost), np.asarray(v_sym), np.asarray(v_cost)
    )
    shape = u_sym.shape[:-1]
    offset = np.broadcast_to(np.asarray(offset), shape).reshape(-1)
    sym, cost, found = _ecn_flat(
        u_sym.reshape(-1, N_M).astype(np.int32),
        u_cost.reshape(-1, N_M).astype(np.int32),
        v_sym.reshape(-1, N_M).astype(np.int32),
        v_cost.reshape(-1, N_M).astype(np.int32),
        offset,
    )
    return sym.reshape(shape + (N_M,)), cost.reshape(shape + (N_M,)), found.reshape(shape)


def check_node(sym, cost, offset):
    sym = np.asarray(sym)
    cost = np.asarray(cost)
    dc = sym.shape[-2]
    if dc < 3:
        raise ValueError("row weight must be at least 3")
    shape = sym.shape[:-2]
    offset = np.broadcast_to(np.asarray(offset), shape)
    m_sym = np.moveaxis(sym, -2, 0)
    m_cost = np.moveaxis(cost, -2, 0)

    # forward and backward chains, one step of each per call
    f_sym, f_cost, f_found = {0: m_sym[0]}, {0: m_cost[0]}, {}
    b_sym, b_cost, b_found = {dc - 1: m_sym[dc - 1]}, {dc - 1: m_cost[dc - 1]}, {}
    for k in range(1, dc - 1):
        back = dc - 1 - k
        s, c, f = ecn(
            np.stack([f_sym[k - 1], m_sym[back]]),
            np.stack([f_cost[k - 1], m_cost[back]]),
            np.stack([m_sym[k], b_sym[back + 1]]),
            np.stack([m_cost[k], b_cost[back + 1]]),
            np.stack([offset, offset]),
        )
        f_sym[k], f_cost[k], f_found[k] = s[0], c[0], f[0]
        b_sym[back], b_cost[back], b_found[back] = s[1], c[1], f[1]

    # merges
    middle = range(1, dc - 1)
    s, c, f = ecn(
        np.stack([f_sym[k - 1] for k in middle]),
        np.stack([f_cost[k - 1] for k in middle]),
        np.stack([b_sym[k + 1] for k in middle]),
        np.stack([b_cost[k + 1] for k in middle]),
        np.stack([offset for _ in middle]),
    )
    out_sym = [b_sym[1]] + list(s) + [f_sym[dc - 2]]
    out_cost = [b_cost[1]] + list(c) + [f_cost[dc - 2]]
    out_found = [b_found[1]] + list(f) + [f_found[dc - 2]]
    return (
        np.stack(out_sym, axis=-2),
        np.stack(out_cost, axis=-2),
        np.stack(out_found, axis=-1),
    )


def decision(
    icost, a_sym, a_cost, a_found, a_uniform, b_sym, b_cost, b_found, b_uniform, shorten, offset, third=None
):
    """Argmin of I + R_A + R_B (+ R_C as third), unsaturated, the lower symbol on ties."""
    posterior = (
        np.asarray(icost)
        + message_costs(a_sym, a_cost, a_found, offset, a_uniform)
        + message_costs(b_sym, b_cost, b_found, offset, b_uniform)
    )
    if third is not None:
        posterior = posterior + message_costs(*third[:3], offset, third[3])
    symbol = np.argmin(posterior, axis=-1)
    return np.where(np.asarray(shorten), 0, symbol)
