"""Layered fixed-point EMS decoder, bit-exact to the RTL, vectorized over frames."""

import numpy as np

from . import ems, gf, tems
from .code import TEMS

N_M = ems.N_M
MAX_ITER = 30


def decode(code, llr, iter_limit, offset, trace=False):
    """Decode soft LLRs (frames, N, 6); returns decisions (frames, N), iterations and syndrome weights.

    The check node follows the code's kind. offset is the job's, which prices the symbols missing
    from every stored message and, in EMS rows, the fillers of the ECNs.

    With trace set, a fourth result holds for every frame a list of its
    iterations, each a dict with the iteration's decisions and syndrome weight
    and, per layer in processing order, the row, the VN of every edge as
    (Z, dc), the uniform flags of every entry's first and second other edge
    ("uniform", "uniform2", the second always set in a weight-2 column), the
    variable-to-check messages before the multiplication ("v2c") and the
    messages written back after the division ("c2v"), each as (sym, cost,
    found) with row position and entry as the leading axes.
    """
    llr = np.asarray(llr)
    if llr.ndim == 2:
        llr = llr[None]
    if llr.ndim != 3 or llr.shape[1:] != (code.n, gf.BITS):
        raise ValueError(f"llr must have shape (frames, {code.n}, 6)")
    if llr.dtype.kind not in "iu" or np.any(np.abs(llr) > 127):
        raise ValueError("soft LLRs are integers in -127..127")
    return _run(code, ems.intrinsic(llr).astype(np.int64), iter_limit, offset, trace)


def decode_costs(code, costs, iter_limit, offset, trace=False):
    """Decode intrinsic costs (frames, N, 64), where costs[f, v, a] is the cost of label a of VN v.

    The costs are integers 0 to 255 and are used as given. Shortened VNs are
    pinned whatever their costs. Results and trace are as for decode.
    """
    costs = np.asarray(costs)
    if costs.ndim == 2:
        costs = costs[None]
    if costs.ndim != 3 or costs.shape[1:] != (code.n, gf.SIZE):
        raise ValueError(f"costs must have shape (frames, {code.n}, 64)")
    if costs.dtype.kind not in "iu" or np.any((costs < 0) | (costs > ems.COST_MAX)):
        raise ValueError("intrinsic costs are integers in 0..255")
    return _run(code, costs.astype(np.int64), iter_limit, offset, trace)


def _run(code, icost, iter_limit, offset, trace):
    if not 1 <= iter_limit <= MAX_ITER:
        raise ValueError("the iteration limit is 1 to 30")

    frames = icost.shape[0]
    layers = code.layers()
    halves = code.vn_halves()
    shorten = code.shortened_mask()

    r_sym = np.zeros((frames, code.slots, N_M), dtype=np.int64)
    r_cost = np.zeros((frames, code.slots, N_M), dtype=np.int64)
    r_found = np.full((frames, code.slots), N_M, dtype=np.int64)
    processed = np.zeros(code.mb, dtype=bool)
    alive = np.arange(frames)

    decisions = np.zeros((frames, code.n), dtype=np.int64)
    iterations = np.zeros(frames, dtype=np.int64)
    weight = np.zeros(frames, dtype=np.int64)
    log = [[] for _ in range(frames)] if trace else None

    for iteration in range(1, iter_limit + 1):
        written = []
        for row, layer in enumerate(layers):
            vn = layer["vn"]
            others = layer["other_slots"]
            # an absent second message or one of a layer not yet processed is uniform
            uniform = ~processed[layer["other_rows"]] | ~layer["other_present"]

            second = None
            if layer["other_present"][:, 1].any():
                other = others[..., 1]
                flag = np.broadcast_to(uniform[:, 1], vn.shape)
                second = (r_sym[:, other], r_cost[:, other], r_found[:, other], flag)
            other = others[..., 0]
            v_sym, v_cost, v_found = ems.vn_message(
                icost[:, vn],
                r_sym[:, other],
                r_cost[:, other],
                r_found[:, other],
                np.broadcast_to(uniform[:, 0], vn.shape),
                shorten[vn],
                offset,
                second,
            )
            p_sym = gf.MUL[v_sym, layer["coef"][:, None]]
            if code.kind == TEMS:
                c_sym, c_cost, c_found = tems.check_node(p_sym, v_cost)
            else:
                c_sym, c_cost, c_found = ems.check_node(p_sym, v_cost, offset)
            c_sym = gf.DIV[c_sym, layer["coef"][:, None]]

            slot = layer["slot"]
            r_sym[:, slot] = c_sym
            r_cost[:, slot] = c_cost
            r_found[:, slot] = c_found
            processed[row] = True
            if trace:
                written.append(
                    {
                        "row": row,
                        "vn": vn,
                        "uniform": uniform[:, 0],
                        "uniform2": uniform[:, 1],
                        "v2c": (v_sym, v_cost, v_found),
                        "c2v": (c_sym, c_cost, c_found),
                    }
                )

        # argmin over every half of the VN, all final for this iteration
        uniform = ~processed[halves["row"]] | ~halves["present"]
        parts = [
            (r_sym[:, slot], r_cost[:, slot], r_found[:, slot], flag) for slot, flag in zip(halves["slot"], uniform)
        ]
        third = parts[2] if halves["present"][2].any() else None
        decided = ems.decision(icost, *parts[0], *parts[1], shorten, offset, third)
        syndrome_weight = code.syndrome_weight(decided)

        if trace:
            for index, frame in enumerate(alive):
                log[frame].append(
                    {
                        "iteration": iteration,
                        "layers": [
                            {
                                "row": entry["row"],
                                "vn": entry["vn"],
                                "uniform": entry["uniform"],
                                "uniform2": entry["uniform2"],
                                "v2c": tuple(part[index] for part in entry["v2c"]),
                                "c2v": tuple(part[index] for part in entry["c2v"]),
                            }
                            for entry in written
                        ],
                        "decisions": decided[index].copy(),
                        "weight": int(syndrome_weight[index]),
                    }
                )

        done = (syndrome_weight == 0) | (iteration == iter_limit)
        finished = alive[done]
        decisions[finished] = decided[done]
        iterations[finished] = iteration
        weight[finished] = syndrome_weight[done]

        keep = ~done
        alive = alive[keep]
        if alive.size == 0:
            break
        icost = icost[keep]
        r_sym = r_sym[keep]
        r_cost = r_cost[keep]
        r_found = r_found[keep]

    if trace:
        return decisions, iterations, weight, log
    return decisions, iterations, weight

