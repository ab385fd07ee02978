# EMS arithmetic: intrinsic costs, VN messages, ECN, check node and decision
import numpy as np
import pytest

from klmodel import ems, gf

PATHS = [
    [(0, j) for j in range(16)],
    [(i, 0) for i in range(1, 16)],
    [(1, j) for j in range(1, 16)],
    [(i, 1) for i in range(2, 16)],
]


def ecn_by_hand(u_sym, u_cost, v_sym, v_cost, offset):
    """The bubble check written out one candidate at a time."""
    step = [0, 0, 0, 0]
    out = []
    for _ in range(16):
        best = None
        for bubble, path in enumerate(PATHS):
            if step[bubble] < len(path):
                i, j = path[step[bubble]]
                cost = min(255, int(u_cost[i]) + int(v_cost[j]))
                if best is None or cost < best[0]:
                    best = (cost, bubble, i, j)
        cost, bubble, i, j = best
        step[bubble] += 1
        sym = int(u_sym[i]) ^ int(v_sym[j])
        if sym not in [s for s, _ in out]:
            out.append((sym, cost))
    found = len(out)
    missing = min(255, out[-1][1] + offset)
    used = {s for s, _ in out}
    out += [(s, missing) for s in range(64) if s not in used][: 16 - found]
    return [s for s, _ in out], [c for _, c in out], found


def random_messages(rng, count, top_cost, alphabet=64):
    sym = np.argsort(rng.random((count, alphabet)), axis=1)[:, :16]
    cost = np.sort(rng.integers(0, top_cost + 1, (count, 16)), axis=1)
    return sym, cost - cost[:, :1]


def check_message(sym, cost, found):
    assert len(set(sym.tolist())) == 16
    assert np.all(np.diff(cost) >= 0)
    assert cost[0] == 0
    assert 1 <= found <= 16
    assert np.all((cost >= 0) & (cost <= 255))


# intrinsic costs
def test_intrinsic_against_definition():
    rng = np.random.default_rng(2)
    llr = rng.integers(-127, 128, (300, 6))
    llr[:50] = rng.integers(-3, 4, (50, 6))
    cost = ems.intrinsic(llr)
    for row in range(llr.shape[0]):
        hard = [int(value < 0) for value in llr[row]]
        for a in range(64):
            total = sum(abs(int(llr[row, i])) for i in range(6) if (a >> i) & 1 != hard[i])
            assert cost[row, a] == min(255, total)
        assert cost[row, sum(h << i for i, h in enumerate(hard))] == 0


def test_intrinsic_half_sums():
    rng = np.random.default_rng(3)
    llr = rng.integers(-127, 128, (100, 6))
    hard = (llr < 0).astype(int)
    magnitude = np.abs(llr)
    lo = np.array([[sum(magnitude[r, i] for i in range(3) if (a >> i) & 1 != hard[r, i]) for a in range(8)] for r in range(100)])
    hi = np.array([[sum(magnitude[r, i + 3] for i in range(3) if (a >> i) & 1 != hard[r, i + 3]) for a in range(8)] for r in range(100)])
    a = np.arange(64)
    assert np.array_equal(ems.intrinsic(llr), np.minimum(255, lo[:, a % 8] + hi[:, a // 8]))


def test_punctured_symbol_has_flat_costs():
    assert np.all(ems.intrinsic(np.zeros(6, dtype=int)) == 0)


# message costs
def test_missing_symbols_share_the_filler_cost():
    # 13 found, last found cost 40, offset 10: fillers and every unlisted symbol cost 50
    sym = np.array([7, 9, 3, 11, 20, 21, 22, 30, 31, 40, 41, 50, 60, 0, 1, 2])
    cost = np.array([0, 1, 2, 5, 8, 9, 10, 20, 21, 30, 33, 38, 40, 50, 50, 50])
    costs = ems.message_costs(sym, cost, 13, 10)
    assert costs[60] == 40 and costs[0] == 50 and costs[63] == 50
    assert np.count_nonzero(costs == 50) == 64 - 13
    assert np.all(ems.message_costs(sym, cost, 13, 10, uniform=True) == 0)


def test_missing_cost_saturates():
    sym = np.arange(16)
    cost = np.array([0] + [250] * 15)
    assert ems.missing_cost(cost, 16, 12) == 255
    assert ems.message_costs(sym, cost, 16, 12)[40] == 255


# variable-to-check messages
def test_vn_message_sorts_by_cost_then_symbol():
    rng = np.random.default_rng(4)
    icost = rng.integers(0, 6, (200, 64))
    other_sym, other_cost = random_messages(rng, 200, 20)
    found = rng.integers(1, 17, 200)
    offset = 5
    sym, cost, out_found = ems.vn_message(icost, other_sym, other_cost, found, False, False, offset)
    for row in range(200):
        total = np.minimum(255, icost[row] + ems.message_costs(other_sym[row], other_cost[row], found[row], offset))
        order = sorted(range(64), key=lambda a: (total[a], a))[:16]
        assert sym[row].tolist() == order
        assert cost[row].tolist() == (total[order] - total[order[0]]).tolist()
        check_message(sym[row], cost[row], out_found[row])
    assert np.all(out_found == 16)


def test_vn_message_of_shortened_symbol():
    sym, cost, found = ems.vn_message(np.full(64, 9), np.arange(16), np.zeros(16, int), 16, False, True, 12)
    assert sym.tolist() == list(range(16))
    assert cost.tolist() == [0] + [255] * 15
    assert found == 16


def test_uniform_other_message_leaves_the_intrinsic_order():
    # first iteration, hard decision 40, |L_5| = 4, offset above the intrinsic spread
    llr = np.array([20, 20, 20, -20, 20, -4])
    icost = ems.intrinsic(llr)
    assert icost[40] == 0 and icost[8] == 4
    zero_list = (np.arange(16), np.zeros(16, dtype=int), 16)
    sym, cost, _ = ems.vn_message(icost, *zero_list, True, False, 30)
    assert sym[0] == 40 and sym[1] == 8 and cost[1] == 4
    # the same list taken as a real message prices 40 at the offset, and 8 leads
    sym, cost, _ = ems.vn_message(icost, *zero_list, False, False, 30)
    assert sym[0] == 8


# elementary check node
def test_ecn_against_hand_written_bubble_check():
    rng = np.random.default_rng(5)
    for top_cost, alphabet in [(3, 64), (12, 64), (60, 64), (255, 64), (10, 20), (30, 16), (250, 18)]:
        u_sym, u_cost = random_messages(rng, 150, top_cost, alphabet)
        v_sym, v_cost = random_messages(rng, 150, top_cost, alphabet)
        offset = rng.integers(0, 40, 150)
        sym, cost, found = ems.ecn(u_sym, u_cost, v_sym, v_cost, offset)
        for row in range(150):
            expected = ecn_by_hand(u_sym[row], u_cost[row], v_sym[row], v_cost[row], offset[row])
            assert (sym[row].tolist(), cost[row].tolist(), int(found[row])) == expected
            check_message(sym[row], cost[row], found[row])


def test_ecn_fillers():
    rng = np.random.default_rng(6)
    u_sym, u_cost = random_messages(rng, 300, 8, 18)
    v_sym, v_cost = random_messages(rng, 300, 8, 18)
    sym, cost, found = ems.ecn(u_sym, u_cost, v_sym, v_cost, 7)
    short = np.flatnonzero(found < 16)
    assert short.size > 50
    for row in short:
        f = found[row]
        real = set(sym[row, :f].tolist())
        fillers = [s for s in range(64) if s not in real][: 16 - f]
        assert sym[row, f:].tolist() == fillers
        assert np.all(cost[row, f:] == min(255, cost[row, f - 1] + 7))
        candidates = {(int(u_sym[row, i] ^ v_sym[row, j]), min(255, int(u_cost[row, i] + v_cost[row, j])))
                      for i in range(16) for j in range(16)}
        assert all((int(s), int(c)) in candidates for s, c in zip(sym[row, :f], cost[row, :f]))


def test_ecn_tie_goes_to_the_lower_bubble():
    # all ties: bubble 0 walks row 0 and takes every candidate
    u_sym = np.array([5] + list(range(16, 31)))
    v_sym = np.arange(16)
    costs = np.array([0] + [5] * 15)
    sym, cost, found = ems.ecn(u_sym, costs, v_sym, costs, 3)
    assert sym.tolist() == [5 ^ j for j in range(16)]
    assert cost.tolist() == costs.tolist()
    assert found == 16


def test_ecn_worked_case_with_duplicates():
    # U = V = symbols 0..15 at costs 0, 1, 3, 3, ...
    #   1: (0,0) sym 0 cost 0      2: (0,1) sym 1 cost 1 (tie with bubble 1)
    #   3: (1,0) sym 1 dropped     4: (1,1) sym 0 dropped
    #   5..16: (0,2)..(0,13) syms 2..13 at cost 3, so F = 14 and 14, 15 are fillers
    syms = np.arange(16)
    costs = np.array([0, 1] + [3] * 14)
    sym, cost, found = ems.ecn(syms, costs, syms, costs, 7)
    assert found == 14
    assert sym.tolist() == list(range(16))
    assert cost.tolist() == [0, 1] + [3] * 12 + [10, 10]


def test_ecn_missing_cost_saturates():
    # U = V = symbols 0..15 at costs 0, 100, 200, ...: syms 0, 1, (1 dropped), 2..14, so F = 15
    syms = np.arange(16)
    costs = np.array([0, 100] + [200] * 14)
    sym, cost, found = ems.ecn(syms, costs, syms, costs, 100)
    assert found == 15
    assert sym.tolist() == list(range(16))
    assert cost.tolist() == [0, 100] + [200] * 13 + [255]


def test_ecn_operand_order_matters():
    rng = np.random.default_rng(7)
    u_sym, u_cost = random_messages(rng, 200, 20)
    v_sym, v_cost = random_messages(rng, 200, 20)
    uv = ems.ecn(u_sym, u_cost, v_sym, v_cost, 4)
    vu = ems.ecn(v_sym, v_cost, u_sym, u_cost, 4)
    assert not np.array_equal(uv[0], vu[0])


# check node
def test_check_node_forward_backward_order():
    rng = np.random.default_rng(8)
    offset = 6
    for dc in (3, 4, 7, 12):
        sym, cost = random_messages(rng, 5 * dc, 25)
        sym = sym.reshape(5, dc, 16)
        cost = cost.reshape(5, dc, 16)
        out = ems.check_node(sym, cost, offset)
        for frame in range(5):
            m = [(sym[frame, k], cost[frame, k]) for k in range(dc)]
            forward = {0: m[0]}
            for k in range(1, dc - 1):
                forward[k] = ems.ecn(*forward[k - 1][:2], *m[k], offset)
            backward = {dc - 1: m[dc - 1]}
            for k in range(dc - 2, 0, -1):
                backward[k] = ems.ecn(*m[k], *backward[k + 1][:2], offset)
            expected = [backward[1]]
            expected += [ems.ecn(*forward[k - 1][:2], *backward[k + 1][:2], offset) for k in range(1, dc - 1)]
            expected.append(forward[dc - 2])
            for k in range(dc):
                assert out[0][frame, k].tolist() == expected[k][0].tolist()
                assert out[1][frame, k].tolist() == expected[k][1].tolist()
                assert out[2][frame, k] == expected[k][2]


def test_check_node_of_sure_inputs():
    # each input sure of its first symbol: every output leads with the XOR of the others
    rng = np.random.default_rng(9)
    sym = np.argsort(rng.random((40, 6, 64)), axis=-1)[..., :16]
    cost = np.broadcast_to(np.array([0] + [60] * 15), (40, 6, 16))
    out_sym, out_cost, _ = ems.check_node(sym, cost, 5)
    lead = np.bitwise_xor.reduce(sym[..., 0], axis=-1)
    assert np.array_equal(out_sym[..., 0], lead[:, None] ^ sym[..., 0])
    assert np.all(out_cost[..., 0] == 0)


def test_check_node_needs_three_edges():
    with pytest.raises(ValueError):
        ems.check_node(np.zeros((2, 16), int), np.zeros((2, 16), int), 1)


# decision
def test_decision_sums_without_saturation_and_ties_low():
    # P(5) = P(7) = 255 + 0 + 255 and P(2) = 200 + 255 + 255, the rest 765. Clamped
    # at 255 every symbol would tie and 0 would win.
    icost = np.full(64, 255)
    icost[2] = 200
    tail = list(range(16, 31))
    high = np.array([0] + [255] * 15)
    a = (np.array([5] + tail), high, 16)
    b = (np.array([7] + tail), high, 16)
    assert ems.decision(icost, *a, False, *b, False, False, 200) == 5
    assert ems.decision(icost, *a, False, *b, False, True, 200) == 0

    flat = np.zeros(64, dtype=int)
    tie = (np.array([12, 3] + list(range(20, 34))), np.zeros(16, int), 16)
    assert ems.decision(flat, *tie, False, *tie, False, False, 9) == 3
    assert ems.decision(flat, *tie, True, *tie, True, False, 9) == 0


def test_permutation_keeps_costs_and_order():
    sym = np.arange(16) + 7
    h = 37
    assert np.array_equal(gf.div(gf.mul(sym, h), h), sym)
