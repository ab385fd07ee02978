"""Bit-exact trellis-EMS check node: deviations, three minima, the extra column and the output selection."""

import numpy as np

from . import gf

N_M = 16
SIZE = gf.SIZE
COST_MAX = 255
MIN_DC = 3
MAX_DC = 24
MINIMA = 3

# an absent value sorts above every cost and sits on no edge
ABSENT = COST_MAX + 1
NO_EDGE = 31

# Inside, a deviation is the 16-bit key cost * 32 + edge, so the order by cost and then edge is the
# order of keys. An absent cost is 1024 there, which keeps any sum with an absent term at 1024 or
# more and apart from the real sums, which stay below 511.
_EDGE_BITS = 5
_EDGE_MASK = (1 << _EDGE_BITS) - 1
_ABSENT_COST = 1024
_ABSENT_KEY = np.uint16(_ABSENT_COST << _EDGE_BITS | NO_EDGE)

# every unordered pair {a, b} with a ^ b = eta and 0 < a < b, lower a ascending, as (31, 63) tables
# for eta = 1 to 63; pairs run down the middle axis so the minimum over them is an elementwise one
_ETA = np.arange(1, SIZE)
PAIR_LOW = np.array([[a for a in range(1, SIZE) if a < a ^ eta] for eta in _ETA], dtype=np.int64).T
PAIR_HIGH = PAIR_LOW ^ _ETA
PAIRS = PAIR_LOW.shape[0]
_PAIR_INDEX = np.arange(PAIRS, dtype=np.uint16)[:, None]

_CHUNK = 256


def saturated_sum(x, y):
    """Sum of two costs at 255, absent when either term is."""
    x = np.asarray(x)
    y = np.asarray(y)
    return np.where((x >= ABSENT) | (y >= ABSENT), ABSENT, np.minimum(x + y, COST_MAX))


def deviations(sym, cost):
    """z, beta and the cost of every deviation of every edge as (..., dc, 64), ABSENT where not offered."""
    sym = np.asarray(sym, dtype=np.int64)
    cost = np.asarray(cost, dtype=np.int64)
    z = sym[..., 0]
    beta = np.bitwise_xor.reduce(z, axis=-1)
    eta = sym[..., 1:] ^ z[..., None]

    table = np.full(sym.shape[:-1] + (SIZE,), ABSENT, dtype=np.int64)
    np.put_along_axis(table, eta, cost[..., 1:], axis=-1)
    return z, beta, table


# keys
def _to_keys(cost, edge):
    cost = np.asarray(cost)
    key = np.asarray(cost, dtype=np.int64) << _EDGE_BITS | np.asarray(edge, dtype=np.int64)
    return np.where(cost >= ABSENT, _ABSENT_KEY, key).astype(np.uint16)


def _cost_of(key):
    cost = (key >> _EDGE_BITS).astype(np.int64)
    return np.where(cost >= ABSENT, ABSENT, cost)


def _edge_of(key):
    return (key & _EDGE_MASK).astype(np.int64)


def _saturate(total):
    # 255 for a real sum past it, ABSENT for any sum with an absent term
    return np.minimum(total, COST_MAX) + (total >= _ABSENT_COST)


def _minima_keys(table):
    dc = table.shape[-2]
    key = _to_keys(table, np.broadcast_to(np.arange(dc)[:, None], table.shape))
    done = np.uint16(0xFFFF)

    keys = []
    for _ in range(MINIMA):
        best = key.min(axis=-2)
        key = np.maximum(key, (key == best[..., None, :]) * done)
        keys.append(np.minimum(best, _ABSENT_KEY))
    return keys


def minima(table):
    """The three cheapest deviations of every eta by (cost, edge), costs and edges, each (..., 3, 64)."""
    keys = np.stack(_minima_keys(np.asarray(table)), axis=-2)
    return _cost_of(keys), np.where(keys == _ABSENT_KEY, NO_EDGE, _edge_of(keys))


# pairs
def _pair_cost(x1, x2, y1, y2):
    same = ((x1 ^ y1) & _EDGE_MASK) == 0
    x1c, x2c, y1c, y2c = (key >> _EDGE_BITS for key in (x1, x2, y1, y2))
    # x1 + y1 never exceeds either sum of the other pricing, and the clamp commutes with the minimum
    alternative = np.minimum(x1c + y2c, x2c + y1c)
    return _saturate(np.maximum(x1c + y1c, alternative * same))


def _pair_path(x1, x2, y1, y2):
    split = ((x1 ^ y1) & _EDGE_MASK) != 0
    x1c, x2c, y1c, y2c = (key >> _EDGE_BITS for key in (x1, x2, y1, y2))
    take_right = ~split & (_saturate(x2c + y1c) < _saturate(x1c + y2c))
    edge_a = np.where(take_right, x2, x1) & _EDGE_MASK
    edge_b = np.where(split | take_right, y1, y2) & _EDGE_MASK
    return edge_a.astype(np.int64), edge_b.astype(np.int64)


def _without(first, second, third, removed):
    """The first two entries of a list once the entry on edge removed, if any, is taken out."""
    hit_first = (first & _EDGE_MASK) == removed
    hit_either = hit_first | ((second & _EDGE_MASK) == removed)
    # entries are in key order, so the larger of an entry and a masked later one is a select
    return np.maximum(first, second * hit_first), np.maximum(second, third * hit_either)


def price_pair(a_cost, a_edge, b_cost, b_edge):
    """Price of pair {a, b} from the first two entries of each list, shapes (..., 2).

    Returns the cost and the edges of a and b, ABSENT and NO_EDGE when it cannot be priced.
    """
    x1, x2 = np.moveaxis(_to_keys(a_cost, a_edge), -1, 0)
    y1, y2 = np.moveaxis(_to_keys(b_cost, b_edge), -1, 0)
    cost = _pair_cost(x1, x2, y1, y2).astype(np.int64)
    edge_a, edge_b = _pair_path(x1, x2, y1, y2)
    absent = cost >= ABSENT
    return np.where(absent, ABSENT, cost), np.where(absent, NO_EDGE, edge_a), np.where(absent, NO_EDGE, edge_b)


def _cheapest(cost):
    """Cheapest of the (..., 31, 63) pair costs of every eta, the lower a on a tie: cost and pair index."""
    best = ((cost << _EDGE_BITS) | _PAIR_INDEX).min(axis=-2)
    return (best >> _EDGE_BITS).astype(np.int64), (best & _EDGE_MASK).astype(np.int64)


def _gather(keys, index):
    return [np.take_along_axis(key, index, axis=-1) for key in keys]


def _column_keys(keys):
    k1 = keys[0]
    low_keys = [key[..., PAIR_LOW] for key in keys]
    high_keys = [key[..., PAIR_HIGH] for key in keys]
    c1 = (k1[..., 1:] >> _EDGE_BITS).astype(np.int64)
    e1 = k1[..., 1:] & _EDGE_MASK
    eta = np.broadcast_to(_ETA, c1.shape)

    # Q, where a single wins a tie
    pair_cost, pick = _cheapest(_pair_cost(low_keys[0], low_keys[1], high_keys[0], high_keys[1]))
    pair_low = PAIR_LOW[pick, _ETA - 1]
    x1, x2 = _gather(keys[:2], pair_low)
    y1, y2 = _gather(keys[:2], pair_low ^ eta)
    pair_a, pair_b = _pair_path(x1, x2, y1, y2)
    single = c1 <= pair_cost
    q_cost = np.where(single, c1, pair_cost)
    e1_wide = e1.astype(np.int64)
    q_path = np.stack([np.where(single, e1_wide, pair_a), np.where(single, e1_wide, pair_b)], axis=-1)
    q_low = np.where(single, 0, pair_low)

    # R, every deviation of edge e1 taken out of both lists
    # With c1 absent the removed edge is NO_EDGE, which only drops absent entries and changes no price.
    removed = e1[..., None, :]
    xr1, xr2 = _without(*low_keys, removed)
    yr1, yr2 = _without(*high_keys, removed)
    r_cost, pick = _cheapest(_pair_cost(xr1, xr2, yr1, yr2))
    r_low = PAIR_LOW[pick, _ETA - 1]
    xr1, xr2 = _without(*_gather(keys, r_low), e1)
    yr1, yr2 = _without(*_gather(keys, r_low ^ eta), e1)
    r_a, r_b = _pair_path(xr1, xr2, yr1, yr2)

    q_absent = q_cost >= ABSENT
    r_absent = r_cost >= ABSENT
    return {
        "q_cost": np.where(q_absent, ABSENT, q_cost),
        "q_path": np.where(q_absent[..., None], NO_EDGE, q_path),
        "q_single": single & ~q_absent,
        "q_low": np.where(q_absent, 0, q_low),
        "r_cost": np.where(r_absent, ABSENT, r_cost),
        "r_path": np.where(r_absent[..., None], NO_EDGE, np.stack([r_a, r_b], axis=-1)),
        "r_low": np.where(r_absent, 0, r_low),
    }


def _with_eta_zero(column):
    padded = {}
    for name, part in column.items():
        shape = part.shape[:-2] + (SIZE, 2) if name.endswith("path") else part.shape[:-1] + (SIZE,)
        fill = {"q_cost": ABSENT, "r_cost": ABSENT, "q_path": NO_EDGE, "r_path": NO_EDGE}.get(name, 0)
        full = np.full(shape, fill, dtype=part.dtype)
        if name.endswith("path"):
            full[..., 1:, :] = part
        else:
            full[..., 1:] = part
        padded[name] = full
    return padded


def extra_column(min_cost, min_edge):
    """Q and R of every eta with their paths, as a dict of (..., 64) arrays with eta 0 absent.

    q_cost and r_cost are ABSENT when absent, q_path and r_path (..., 64, 2) hold the path's
    edges (a single repeats e1, an absent value has NO_EDGE twice), q_single tells a single
    from a pair, and q_low and r_low give the lower a of the pair (0 otherwise).
    """
    keys = _to_keys(min_cost, min_edge)
    return _with_eta_zero(_column_keys([keys[..., k, :] for k in range(MINIMA)]))


def edge_costs(min_cost, min_edge, column, dc):
    """The cost edge i gives every eta, (..., dc, 64), 255 where unreachable and 0 at eta 0."""
    edge = np.arange(dc, dtype=np.int16)[:, None]
    narrow = lambda part: np.ascontiguousarray(part, dtype=np.int16)[..., None, :]
    min_cost = np.asarray(min_cost)
    c1 = narrow(min_cost[..., 0, :])
    c2 = narrow(min_cost[..., 1, :])
    e1 = narrow(np.asarray(min_edge)[..., 0, :])
    q_path = [narrow(column["q_path"][..., k]) for k in range(2)]
    r_path = [narrow(column["r_path"][..., k]) for k in range(2)]

    # Every fallback is at least Q and c2 at least c1, so each choice below is a maximum.
    on_q = (q_path[0] == edge) | (q_path[1] == edge)
    on_r = (r_path[0] == edge) | (r_path[1] == edge)
    single = np.maximum(c1, c2 * (e1 == edge))
    fallback = np.minimum(single, np.maximum(narrow(column["r_cost"]), np.int16(ABSENT) * on_r))
    cost = np.minimum(np.maximum(narrow(column["q_cost"]), fallback * on_q), COST_MAX)
    cost[..., 0] = 0
    return cost


def select(z, beta, costs):
    """The 16 cheapest of the 64 candidates of each edge by (cost, symbol)."""
    flip = (np.asarray(beta)[..., None] ^ np.asarray(z))[..., None]
    key = np.asarray(costs) * SIZE + (np.arange(SIZE) ^ flip)
    best = np.sort(np.partition(key, N_M - 1, axis=-1)[..., :N_M], axis=-1)
    return best & (SIZE - 1), best >> gf.BITS


def _check_node_rows(sym, cost):
    dc = sym.shape[-2]
    z, beta, table = deviations(sym, cost)
    keys = _minima_keys(table)
    stacked = np.stack(keys, axis=-2)
    min_cost = np.minimum(stacked >> _EDGE_BITS, ABSENT).astype(np.int32)
    min_edge = (stacked & _EDGE_MASK).astype(np.int32)
    column = _with_eta_zero(_column_keys(keys))
    return select(z, beta, edge_costs(min_cost, min_edge, column, dc))


def check_node(sym, cost):
    """T-EMS outputs of rows (..., dc, 16) in edge order, before the division: sym, cost and found."""
    sym = np.asarray(sym)
    cost = np.asarray(cost)
    if sym.shape != cost.shape or sym.ndim < 2 or sym.shape[-1] != N_M:
        raise ValueError("sym and cost must both have shape (..., dc, 16)")
    dc = sym.shape[-2]
    if not MIN_DC <= dc <= MAX_DC:
        raise ValueError(f"T-EMS takes rows of weight {MIN_DC} to {MAX_DC}, got {dc}")
    if np.any(cost < 0) or np.any(cost > COST_MAX):
        raise ValueError("costs are 8 bits")

    flat_sym = sym.reshape(-1, dc, N_M)
    flat_cost = cost.reshape(-1, dc, N_M)
    out_sym = np.empty(flat_sym.shape, dtype=np.int64)
    out_cost = np.empty(flat_sym.shape, dtype=np.int64)
    for start in range(0, flat_sym.shape[0], _CHUNK):
        part = slice(start, start + _CHUNK)
        out_sym[part], out_cost[part] = _check_node_rows(flat_sym[part], flat_cost[part])
    found = np.full(sym.shape[:-1], N_M, dtype=np.int64)
    return out_sym.reshape(sym.shape), out_cost.reshape(sym.shape), found
