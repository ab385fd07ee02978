#!/usr/bin/env python3
"""Generates the test codes in codes/*.json: decoder codes of column weight 2 and 3, T-EMS codes and illegal ones."""

import argparse
import json
from pathlib import Path

import galois
import numpy as np

GF = galois.GF(2**6, irreducible_poly="x^6+x+1")
SEED = 6464
OUT_DIR = Path(__file__).resolve().parent / "codes"


_ELEMENTS = GF.elements
_MUL = (_ELEMENTS[:, None] * _ELEMENTS[None, :]).view(np.ndarray).tolist()
_INV = [0] + (GF.Ones(63) / _ELEMENTS[1:]).view(np.ndarray).tolist()


def gf_mul(a, b):
    return _MUL[a][b]


def gf_div(a, b):
    return _MUL[a][_INV[b]]


# base graphs, given as the block rows of every information column
BASES = {
    "n192_r12": {
        "z": 32, "nb": 6, "mb": 3,
        "info_rows": [(0, 1), (1, 2), (0, 2)],
        "punct": 0, "shorten": 0,
        "distinct_parity": True,
    },
    "n384_r13": {
        "z": 64, "nb": 6, "mb": 4,
        "info_rows": [(0, 2), (1, 3)],
        "punct": 16, "shorten": 16,
    },
    "n384_r56": {
        "z": 16, "nb": 24, "mb": 4,
        "info_rows": [(0, 1)] * 3 + [(1, 2)] * 3 + [(2, 3)] * 3 + [(0, 3)] * 3 + [(0, 2)] * 4 + [(1, 3)] * 4,
        "punct": 16, "shorten": 32,
        "walk_len": 5, "coef_walk_len": 4,
    },
    "n288_r23": {
        "z": 48, "nb": 6, "mb": 2,
        "info_rows": [(0, 1)] * 4,
        "punct": 0, "shorten": 24,
        "k0_skew": (0, 5, -2, 3),
    },
    "w3_n192_r12": {
        "z": 32, "nb": 6, "mb": 3,
        "info_rows": [(0, 1, 2)] * 3,
        "punct": 0, "shorten": 0,
        "distinct_parity": True, "no_four_cycles": True,
    },
    "w3_n384_r13": {
        "z": 32, "nb": 12, "mb": 8,
        "info_rows": [(0, 2, 5), (1, 3, 6), (2, 4, 7), (0, 4, 6)],
        "punct": 16, "shorten": 16,
        "no_four_cycles": True,
    },
    "w3_mixed_rw12": {
        "z": 16, "nb": 24, "mb": 8,
        "info_rows": [
            (0, 1, 4), (0, 1), (0, 2), (0, 2, 5), (0, 3), (0, 3, 6), (0, 5), (0, 4, 7),
            (0, 6), (1, 3, 5), (0, 7), (2, 4, 6), (2, 4), (3, 5, 7), (2, 6), (1, 6, 7),
        ],
        "punct": 16, "shorten": 24,
        "walk_len": 5, "coef_walk_len": 4, "no_four_cycles": True,
    },
    # rows 0 and 5 meet only in the last parity column
    "w3_c1": {
        "z": 16, "nb": 24, "mb": 6,
        "info_rows": [
            (0, 1, 2), (0, 3, 4), (0, 1, 3), (0, 2, 4), (0, 1, 4), (0, 2, 3), (0, 1, 2), (0, 3, 4), (0, 1, 3),
            (1, 2, 5), (3, 4, 5), (1, 3, 5), (2, 4, 5), (1, 4, 5), (2, 3, 5), (2, 4, 5), (1, 4, 5), (2, 3, 5),
        ],
        "punct": 0, "shorten": 0,
        "walk_len": 4, "coef_walk_len": 3, "shift_trials": 100, "no_four_cycles": True,
    },
    "w3_z64": {
        "z": 64, "nb": 6, "mb": 3,
        "info_rows": [(0, 1, 2), (0, 2), (0, 1, 2)],
        "punct": 32, "shorten": 16,
        "no_four_cycles": True,
    },
    # T-EMS codes, drawn after the others so that their files stay as they were
    "t_n384_r56_w3": {
        "z": 16, "nb": 24, "mb": 4,
        "info_rows": [(1, 2, 3), (0, 2, 3), (0, 1, 3), (0, 1, 2)] * 5,
        "punct": 0, "shorten": 0,
        "walk_len": 4, "coef_walk_len": 3, "shift_trials": 40, "no_four_cycles": True,
        "kind": "tems", "offset": 2,
    },
    # rows 0 and 1 hold every information column, so 4-cycles cannot all be avoided
    "t_n384_rw22": {
        "z": 16, "nb": 24, "mb": 4,
        "info_rows": [(0, 1, 2), (0, 1, 3)] * 10,
        "punct": 0, "shorten": 0,
        "walk_len": 4, "coef_walk_len": 3, "shift_trials": 40,
        "kind": "tems",
    },
    "t_n384_r56_ps": {
        "z": 16, "nb": 24, "mb": 4,
        "info_rows": [(0, 1, 2), (1, 2, 3), (0, 2, 3), (0, 1, 3)] * 2
        + [(0, 2), (1, 3), (0, 1), (2, 3), (0, 3), (1, 2)] * 2,
        "punct": 16, "shorten": 32,
        "walk_len": 4, "coef_walk_len": 3, "shift_trials": 40, "no_four_cycles": True,
        "kind": "tems", "offset": 3,
    },
    "t_n192_rw3": {
        "z": 32, "nb": 6, "mb": 3,
        "info_rows": [(1, 2), (0, 1, 2), (1, 2)],
        "punct": 0, "shorten": 0,
        "no_four_cycles": True,
        "kind": "tems",
    },
    "t_n384_z64": {
        "z": 64, "nb": 6, "mb": 3,
        "info_rows": [(0, 1, 2)] * 3,
        "punct": 0, "shorten": 0,
        "no_four_cycles": True,
        "kind": "tems", "offset": 5,
    },
    # the smallest code of three block rows, for cheap jobs at the top level
    "n96_r12": {
        "z": 16, "nb": 6, "mb": 3,
        "info_rows": [(0, 1), (1, 2), (0, 2)],
        "punct": 0, "shorten": 0,
        "distinct_parity": True,
    },
}

# codes that reuse another's matrix under a new name, with the fields that change
COPIES = {
    "t_n192_r12": ("n192_r12", {"kind": "tems"}),
    "n384_r56_full": ("n384_r56", {"punct": 0, "shorten": 0}),
    # more punctured symbols than one 16-VN group, so whole groups lie in the punctured part
    "n96_r12_p17": ("n96_r12", {"punct": 17, "k0": [0, 0, 0, 0]}),
    "n96_r12_p33": ("n96_r12", {"punct": 33, "k0": [0, 0, 0, 0]}),
}

# Codes that only the tests naming them load, from their own folder. A test that sweeps every
# file of the main folder, such as one that commits or encodes every code, leaves them out.
BY_NAME = ("n96_r12", "n384_r56_full", "n96_r12_p17", "n96_r12_p33")
BY_NAME_DIR = "by_name"

# refused for their check node: an accepted code's matrix under other CODE_CNP settings
CHECK_NODE = 11
REFUSED_COPIES = {
    "bad_check_node_r56_w3": ("t_n384_r56_w3", {"kind": None, "offset": None}, CHECK_NODE),
    "bad_check_node_rw22_offset": ("t_n384_rw22", {"kind": None, "offset": 4}, CHECK_NODE),
}


def column_rows(base):
    mb = base["mb"]
    rows = list(base["info_rows"])
    rows += [tuple(sorted((j, (j + 1) % mb))) for j in range(mb)]
    return rows


def directed_edges(rows, shifts):
    """Each block column as directed edges between every ordered pair of its block rows, with their voltages."""
    edges = []
    for col, (block_rows, shift) in enumerate(zip(rows, shifts)):
        # VN t of the column meets row r at position (t - s) mod z
        for first in range(len(block_rows)):
            for second in range(first + 1, len(block_rows)):
                edges.append((block_rows[first], block_rows[second], col, shift[first] - shift[second]))
                edges.append((block_rows[second], block_rows[first], col, shift[second] - shift[first]))
    return edges


def walk_counts(rows, shifts, z, max_len):
    """Tailless closed walks of the base graph with zero voltage, by length.

    Each one lifts to cycles (or repeated cycles) of that length in the check
    graph, so the counts rank shift sets by their short cycles.
    """
    edges = directed_edges(rows, shifts)
    count = len(edges)
    step = np.array([[int(a[1] == b[0] and a[2] != b[2]) for b in edges] for a in edges])
    volt = np.array([e[3] % z for e in edges])
    state = np.zeros((count, count, z), dtype=np.int64)
    state[np.arange(count), np.arange(count), volt] = 1
    closes = step.T.astype(bool)
    counts = []
    for _ in range(2, max_len + 1):
        state = np.einsum("fev,eg->fgv", state, step)
        for g in range(count):
            state[:, g] = np.roll(state[:, g], volt[g], axis=-1)
        counts.append(int(state[:, :, 0][closes].sum()))
    return counts


def zero_walks(rows, shifts, z, max_len):
    """Base walks whose lifts are simple cycles, as lists of directed edges."""
    edges = directed_edges(rows, shifts)
    result = []

    def extend(path, visited, total):
        last = edges[path[-1]]
        first = edges[path[0]]
        for index, edge in enumerate(edges):
            if edge[0] != last[1] or edge[2] == last[2]:
                continue
            vertex = (edge[1], (total + edge[3]) % z)
            if vertex == (first[0], 0):
                if edge[2] != first[2]:
                    result.append(path + [index])
                continue
            if vertex in visited or len(path) + 1 == max_len:
                continue
            visited.add(vertex)
            extend(path + [index], visited, total + edge[3])
            visited.discard(vertex)

    for index, edge in enumerate(edges):
        extend([index], {(edge[0], 0), (edge[1], edge[3] % z)}, edge[3])
    return result, edges


def bad_walk(walk, edges, coef, rows):
    """True when the lifted cycles of this walk carry a nonzero codeword."""
    # a weight-3 VN on the cycle also meets a check off it, which the cycle cannot satisfy
    if any(len(rows[edges[here][2]]) != 2 for here in walk):
        return False
    product = 1
    for here, nxt in zip(walk, walk[1:] + walk[:1]):
        row = edges[here][1]
        product = gf_mul(product, gf_div(coef[(row, edges[here][2])], coef[(row, edges[nxt][2])]))
    return product == 1


def closing(mb, parity_coef):
    a = [parity_coef[(j, j)] for j in range(mb)]
    b = [parity_coef[(j, (j - 1) % mb)] for j in range(mb)]
    w = [1]
    for j in range(mb - 1):
        w.append(gf_div(gf_mul(w[j], a[j]), b[j + 1]))
    return gf_mul(w[-1], a[-1]) ^ b[0]


def four_cycle_free_shifts(rows, z, rng, tries=2000):
    """Shifts drawn column by column, each redrawn while it closes a 4-cycle with the columns before it."""
    mb = max(max(pair) for pair in rows) + 1
    info = len(rows) - mb
    # voltage of every pair of block rows already used, the parity columns' zeros first
    used = {tuple(sorted((j, (j + 1) % mb))): {0} for j in range(mb)}
    shifts = []
    for pair in rows[:info]:
        for _ in range(tries):
            shift = tuple(int(s) for s in rng.integers(0, z, len(pair)))
            volts = {
                (pair[a], pair[b]): (shift[a] - shift[b]) % z
                for a in range(len(pair))
                for b in range(a + 1, len(pair))
            }
            if all(volt not in used.get(key, set()) for key, volt in volts.items()):
                break
        for key, volt in volts.items():
            used.setdefault(key, set()).add(volt)
        shifts.append(shift)
    return shifts + [(0, 0)] * mb


def design(name, base, rng, shift_trials, coef_trials):
    z, nb, mb = base["z"], base["nb"], base["mb"]
    rows = column_rows(base)
    info = nb - mb
    walk_len = base.get("walk_len", 6)

    # shifts: fewest zero-voltage walks, shortest first
    best = None
    for _ in range(base.get("shift_trials", shift_trials)):
        if base.get("no_four_cycles"):
            shifts = four_cycle_free_shifts(rows, z, rng)
        else:
            shifts = [tuple(int(s) for s in rng.integers(0, z, len(pair))) for pair in rows[:info]] + [(0, 0)] * mb
        counts = walk_counts(rows, shifts, z, walk_len)
        if best is None or counts < best[0]:
            best = (counts, shifts)
    counts, shifts = best

    # coefficients: nonsingular parity part, fewest short cycles that carry a codeword
    walks, edges = zero_walks(rows, shifts, z, base.get("coef_walk_len", walk_len))
    best = None
    for _ in range(coef_trials):
        coef = {}
        for col, pair in enumerate(rows):
            for r in pair:
                coef[(r, col)] = int(rng.integers(1, 64))
        parity = {(r, col - info): value for (r, col), value in coef.items() if col >= info}
        if closing(mb, parity) == 0:
            continue
        if base.get("distinct_parity") and any(
            coef[(r0, col)] == coef[(r1, col)] for col, (r0, r1) in enumerate(rows[info:], info)
        ):
            continue
        bad = sum(bad_walk(walk, edges, coef, rows) for walk in walks)
        if best is None or bad < best[0]:
            best = (bad, coef)
        if bad == 0:
            break
    bad, coef = best

    entries = []
    for col, pair in enumerate(rows):
        for r, s in zip(pair, shifts[col]):
            entries.append([r, col, s, coef[(r, col)]])
    entries.sort()

    n = nb * z
    length = 6 * (n - base["punct"] - base["shorten"])
    skew = base.get("k0_skew", (0, 0, 0, 0))
    k0 = [(length * rv) // 4 + skew[rv] for rv in range(4)]
    girth = next((2 * (2 + i) for i, c in enumerate(counts) if c), None)
    stats = {"girth": girth, "walks": counts, "short": len(walks), "bad": bad}
    data = {
        "name": name,
        "z": z, "nb": nb, "mb": mb,
        "punct": base["punct"], "shorten": base["shorten"],
        "k0": k0,
    }
    # CODE_COUNT stays 0 where it would be 2 nb, as software of column weight 2 leaves it
    if len(entries) > 2 * nb:
        data["count"] = len(entries)
    for key in ("kind", "offset"):
        if key in base:
            data[key] = base[key]
    data.update(entries=entries, refuse=0)
    return data, stats


def dual_diagonal_code(z, nb, mb, info_rows, k0=(0, 0, 0, 0), punct=0, shorten=0):
    """A plain legal code with simple shifts, the starting point of the illegal ones."""
    rows = list(info_rows) + [tuple(sorted((j, (j + 1) % mb))) for j in range(mb)]
    entries = []
    info = nb - mb
    for col, pair in enumerate(rows):
        for r in pair:
            shift = 0 if col >= info else (col + 3 * r) % z
            entries.append([r, col, shift, 1 + (7 * col + 11 * r) % 63])
    entries.sort()
    return {"z": z, "nb": nb, "mb": mb, "punct": punct, "shorten": shorten, "k0": list(k0), "entries": entries}


def find(entries, row, col):
    return next(e for e in entries if e[0] == row and e[1] == col)


def illegal_codes():
    base = lambda: dual_diagonal_code(16, 6, 3, [(0, 1), (1, 2), (0, 2)])
    codes = {}

    # DIMENSIONS
    codes["bad_dimensions_z40"] = dict(base(), z=40), 1
    codes["bad_dimensions_mb1"] = dual_diagonal_code(16, 6, 2, [(0, 1)] * 4), 1
    codes["bad_dimensions_mb1"][0]["mb"] = 1
    codes["bad_dimensions_n448"] = dual_diagonal_code(64, 7, 3, [(0, 1), (1, 2), (0, 2), (0, 1)]), 1
    codes["bad_dimensions_rate67"] = dual_diagonal_code(16, 14, 2, [(0, 1)] * 12), 1
    codes["bad_dimensions_rate16"] = dual_diagonal_code(16, 6, 5, [(0, 2)]), 1
    codes["bad_dimensions_mb13"] = dual_diagonal_code(
        16, 20, 13, [(j, (j + 2) % 13) for j in range(7)]
    ), 1
    wide = dual_diagonal_code(16, 24, 4, [(0, 2)] * 10 + [(1, 3)] * 10)
    wide["nb"] = 25
    codes["bad_dimensions_nb25"] = wide, 1

    # ORDER
    swapped = base()
    swapped["entries"][1], swapped["entries"][2] = swapped["entries"][2], swapped["entries"][1]
    codes["bad_order_swapped"] = swapped, 2
    high_row = base()
    high_row["entries"][-1][0] = 3
    codes["bad_order_row"] = high_row, 2
    high_col = base()
    find(high_col["entries"], 2, 5)[1] = 6
    codes["bad_order_column"] = high_col, 2

    # SAME_ROW: column 0 placed twice in row 0, row 1 loses it
    same = base()
    entries = [e for e in same["entries"] if not (e[0] == 1 and e[1] == 0)]
    entries.append([0, 0, 5, 9])
    same["entries"] = sorted(entries)
    codes["bad_same_row"] = same, 3

    # COLUMN_WEIGHT: column 2 takes column 1's place in row 1
    weight = base()
    find(weight["entries"], 1, 1)[1] = 2
    weight["entries"].sort()
    codes["bad_column_weight"] = weight, 4

    # ROW_WEIGHT for either kind, and rows of 13 and 16 in an EMS code for CHECK_NODE
    low = dual_diagonal_code(16, 6, 3, [(0, 1), (0, 1), (0, 1)])
    codes["bad_row_weight_2"] = low, 5
    codes["bad_row_weight_2_tems"] = dict(low, kind="tems"), 5
    high = lambda: dual_diagonal_code(16, 18, 3, [(0, 1)] * 10 + [(0, 2)] * 1 + [(1, 2)] * 4)
    codes["bad_row_weight_13"] = high(), CHECK_NODE
    # a lower-numbered reason wins over CHECK_NODE
    codes["bad_rate_match_rw13"] = dict(high(), punct=128, shorten=128), 9

    # ENTRY
    zero = base()
    zero["entries"][0][3] = 0
    codes["bad_entry_coef0"] = zero, 6
    shift = base()
    shift["entries"][0][2] = 16
    codes["bad_entry_shift"] = shift, 6

    # PARITY
    parity_shift = base()
    find(parity_shift["entries"], 1, 4)[2] = 1
    codes["bad_parity_shift"] = parity_shift, 7
    parity_shape = dual_diagonal_code(16, 6, 3, [(0, 1), (1, 2), (0, 2)])
    # parity column 3 moves from rows (0, 1) to rows (0, 2), info column 2 from (0, 2) to (0, 1)
    find(parity_shape["entries"], 1, 3)[0] = 2
    find(parity_shape["entries"], 2, 2)[0] = 1
    parity_shape["entries"].sort()
    codes["bad_parity_shape"] = parity_shape, 7

    # SINGULAR: D = w2 a2 + b0 = 0
    singular = base()
    a = [find(singular["entries"], j, 3 + j)[3] for j in range(3)]
    b = [find(singular["entries"], j, 3 + (j - 1) % 3)[3] for j in range(3)]
    w1 = gf_div(a[0], b[1])
    w2 = gf_div(gf_mul(w1, a[1]), b[2])
    find(singular["entries"], 0, 5)[3] = gf_mul(w2, a[2])
    codes["bad_singular"] = singular, 8

    # RATE_MATCH
    codes["bad_rate_match_ps"] = dict(base(), punct=24, shorten=24), 9
    k0 = base()
    k0["k0"] = [0, 100, 6 * 96, 10]
    codes["bad_rate_match_k0"] = k0, 9

    # column weight 3
    heavy = lambda: dual_diagonal_code(16, 6, 3, [(0, 1, 2), (0, 1), (1, 2)])
    assert closing(3, {(r, c - 3): h for r, c, _, h in heavy()["entries"] if c >= 3}) != 0

    # the table holds 72 entries, so the 73rd is never written
    over = dual_diagonal_code(
        16, 24, 6, [(0, 1, 2, 3), (2, 3, 4, 5), (0, 1, 4, 5)] * 2 + [(0, 1, 2), (3, 4, 5), (0, 2, 4), (1, 3, 5)] * 3
    )
    assert len(over["entries"]) == 72
    over["count"] = 73
    codes["bad_dimensions_count73"] = over, 1

    same_w3 = heavy()
    find(same_w3["entries"], 2, 0)[0] = 1
    same_w3["entries"].sort()
    codes["bad_same_row_w3"] = same_w3, 3

    # the empty column of the review, whose VNs no pass would decide
    codes["bad_column_weight_0"] = dual_diagonal_code(
        16, 12, 6, [(0, 1, 2), (3, 4, 5), (0, 2, 4), (1, 3, 5), (), (0, 3)]
    ), 4
    codes["bad_column_weight_1"] = dual_diagonal_code(16, 6, 3, [(0, 1, 2), (1,), (0, 2)]), 4
    codes["bad_column_weight_4"] = dual_diagonal_code(16, 6, 4, [(0, 1, 2, 3), (0, 2)]), 4

    parity_three = heavy()
    parity_three["entries"].append([2, 3, 0, 17])
    parity_three["entries"].sort()
    codes["bad_parity_weight_3"] = parity_three, 7
    # a CODE_COUNT one short drops the last parity entry
    parity_one = base()
    parity_one["count"] = 11
    parity_one["entries"] = parity_one["entries"][:11]
    codes["bad_parity_weight_1"] = parity_one, 7

    # the starting point must fail nothing but the check under test
    start = base()
    parity = {(r, c - 3): h for r, c, _, h in start["entries"] if c >= 3}
    assert closing(3, parity) != 0

    result = {}
    for name, (data, reason) in codes.items():
        if "count" not in data and len(data["entries"]) != 2 * data["nb"]:
            data["count"] = len(data["entries"])
        if "count" in data or "kind" in data:
            data = {key: data[key] for key in ("z", "nb", "mb", "punct", "shorten", "k0", "count", "kind", "entries")
                    if key in data}
        result[name] = dict(data, name=name, refuse=reason)
    return result


def ordered(data):
    """The fields of a code file in their usual order."""
    keys = ("name", "z", "nb", "mb", "punct", "shorten", "k0", "count", "kind", "offset", "entries", "refuse")
    return {key: data[key] for key in keys if data.get(key) is not None}


def copied(source, name, changes, refuse=0):
    data = dict(source, name=name, refuse=refuse)
    data.update(changes)
    return ordered(data)


def check_with_galois(data, rng, frames=20):
    """Fails unless the parity part is invertible and H times every encoded codeword is zero."""
    z, nb, mb = data["z"], data["nb"], data["mb"]
    h = GF.Zeros((mb * z, nb * z))
    position = np.arange(z)
    for row, col, shift, coef in data["entries"]:
        h[row * z + position, col * z + (position + shift) % z] = coef
    k = (nb - mb) * z
    parity = np.linalg.inv(h[:, k:])
    info = GF(rng.integers(0, 64, (k, frames)))
    info[k - data["shorten"] : k] = 0
    words = np.concatenate([info, -(parity @ (h[:, :k] @ info))])
    if np.any(h @ words != 0):
        raise AssertionError(f"{data['name']}: H c is not zero")


def write(name, data, folder=OUT_DIR):
    text = json.dumps(data, indent=None, separators=(", ", ": "))
    # one entry a line keeps diffs readable
    text = text.replace("[[", "[\n    [").replace("], [", "],\n    [").replace("]], ", "]\n  ], ")
    (folder / f"{name}.json").write_text(text + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--shift-trials", type=int, default=300)
    parser.add_argument("--coef-trials", type=int, default=3000)
    parser.add_argument("--out", type=Path, default=OUT_DIR, help="folder of the code files")
    args = parser.parse_args()

    args.out.mkdir(exist_ok=True)
    (args.out / BY_NAME_DIR).mkdir(exist_ok=True)
    rng = np.random.default_rng(SEED)
    checks = np.random.default_rng(SEED + 1)
    legal = {}
    for name, base in BASES.items():
        data, stats = design(name, base, rng, args.shift_trials, args.coef_trials)
        legal[name] = data
        girth = stats["girth"] or f"over {2 * (len(stats['walks']) + 1)}"
        print(f"{name}: Tanner girth {girth}, zero-voltage walks by length {stats['walks']}, "
              f"{stats['bad']} of {stats['short']} short ones carry a codeword")
    for name, (source, changes) in COPIES.items():
        legal[name] = copied(legal[source], name, changes)
        print(f"{name}: {source} with {changes}")
    for name, data in legal.items():
        check_with_galois(data, checks)
        write(name, data, args.out / BY_NAME_DIR if name in BY_NAME else args.out)

    refused = illegal_codes()
    for name, (source, changes, reason) in REFUSED_COPIES.items():
        refused[name] = copied(legal[source], name, changes, reason)
    for name, data in refused.items():
        write(name, data, args.out)
        print(f"{name}: refuse {data['refuse']}")


if __name__ == "__main__":
    main()
