# Trellis-EMS check node: worked example, tie rules, saturation and a brute-force reference
import itertools

import numpy as np
import pytest

from klmodel import gf, tems

ABSENT = tems.ABSENT
FILLER_COST = 200


def row_of(offers, z=None, filler_cost=FILLER_COST):
    """Inputs (dc, 16) from each edge's {deviation: cost}, the rest of its 15 deviations at filler_cost.

    Fillers take the highest unused deviations, so their pairs stay clear of the low ones under test.
    """
    dc = len(offers)
    z = [0] * dc if z is None else z
    sym = np.zeros((dc, 16), dtype=np.int64)
    cost = np.zeros((dc, 16), dtype=np.int64)
    for edge, offer in enumerate(offers):
        spare = [eta for eta in range(63, 0, -1) if eta not in offer][: 15 - len(offer)]
        pairs = sorted(list(offer.items()) + [(eta, filler_cost) for eta in spare], key=lambda item: item[1])
        sym[edge, 0] = z[edge]
        cost[edge, 0] = 0
        for k, (eta, value) in enumerate(pairs, 1):
            sym[edge, k] = eta ^ z[edge]
            cost[edge, k] = value
    return sym, cost


def column_of(sym, cost):
    _, _, table = tems.deviations(sym, cost)
    min_cost, min_edge = tems.minima(table)
    return min_cost, min_edge, tems.extra_column(min_cost, min_edge)


def random_rows(rng, count, dc, top_cost):
    sym = np.argsort(rng.random((count, dc, 64)), axis=-1)[..., :16]
    cost = np.sort(rng.integers(0, top_cost + 1, (count, dc, 16)), axis=-1)
    cost[..., 0] = 0
    return sym, cost


# brute force
def brute_force(sym, cost):
    """Every configuration of at most two deviations, chosen and priced one at a time.

    The tie rules of the pricing are written as an order on configurations: a pair
    {a, b} on edges (p, q) with the ranks of p among a's offers and of q among b's
    (by cost, then edge) is ordered by cost, then the rank sum, then a's rank. This
    picks x1 + y1 when it is allowed and x1 + y2 over x2 + y1 on a tie otherwise.
    """
    dc = len(sym)
    z = [int(sym[j][0]) for j in range(dc)]
    beta = 0
    for value in z:
        beta ^= value
    offers = [{int(sym[j][k]) ^ z[j]: int(cost[j][k]) for k in range(1, 16)} for j in range(dc)]

    def ranked(eta, without=None):
        found = sorted((offers[j][eta], j) for j in range(dc) if eta in offers[j] and j != without)
        return {edge: rank for rank, (_, edge) in enumerate(found)}, found

    outputs = []
    exact = []
    table = {}
    for eta in range(1, 64):
        ranks, singles = ranked(eta)
        e1 = singles[0][1] if singles else None

        def pairs(without):
            found = []
            for a in range(1, 64):
                b = a ^ eta
                if not a < b:
                    continue
                rank_a, _ = ranked(a, without)
                rank_b, _ = ranked(b, without)
                for p, q in itertools.product(rank_a, rank_b):
                    if p != q:
                        price = min(255, offers[p][a] + offers[q][b])
                        found.append(((price, a, rank_a[p] + rank_b[q], rank_a[p]), {p, q}))
            return found

        every_pair = pairs(None)
        choices = [((c, 0, 0, 0, 0), {j}) for c, j in singles[:1]]
        choices += [((key[0], 1) + key[1:], path) for key, path in every_pair]
        q = min(choices, key=lambda item: item[0]) if choices else None
        avoiding = pairs(e1)
        r = min(avoiding, key=lambda item: item[0]) if avoiding else None
        table[eta] = (q, r, singles)

        # the exact cost for every edge: configurations that leave it out
        exact.append(
            [
                min(
                    [c for c, j in singles if j != i]
                    + [key[0] for key, path in every_pair if i not in path]
                    + [255]
                )
                for i in range(dc)
            ]
        )

    for i in range(dc):
        costs = {0: 0}
        for eta in range(1, 64):
            q, r, singles = table[eta]
            if q is None:
                costs[eta] = 255
            elif i not in q[1]:
                costs[eta] = q[0][0]
            else:
                options = [c for c, j in singles if j != i][:1]
                if r is not None and i not in r[1]:
                    options.append(r[0][0])
                costs[eta] = min(options + [255])
        candidates = sorted((costs[eta], beta ^ z[i] ^ eta) for eta in range(64))[:16]
        outputs.append(([s for _, s in candidates], [c for c, _ in candidates]))
    return outputs, table, np.array(exact).T


def output_cost_of(sym_row, cost_row, symbol):
    where = np.flatnonzero(sym_row == symbol)
    return int(cost_row[where[0]]) if where.size else None


# worked example, a flat edge 0
def worked_example():
    return row_of(
        [
            {eta: 0 for eta in range(1, 16)},
            {1: 2, 2: 4},
            {1: 3, 3: 1},
        ],
        filler_cost=10,
    )


def test_worked_example_minima_and_column():
    sym, cost = worked_example()
    min_cost, min_edge, column = column_of(sym, cost)
    assert min_cost[:, 2].tolist() == [0, 4, ABSENT]
    assert min_edge[:, 2].tolist() == [0, 1, tems.NO_EDGE]
    assert column["q_cost"][2] == 0 and column["q_single"][2]
    assert column["q_path"][2].tolist() == [0, 0]
    assert column["r_cost"][2] == 3 and column["r_low"][2] == 1
    assert sorted(column["r_path"][2].tolist()) == [1, 2]


def test_worked_example_outputs():
    sym, cost = worked_example()
    out_sym, out_cost, found = tems.check_node(sym, cost)
    assert found.tolist() == [16, 16, 16]
    # beta and every z are 0, so the symbol is the deviation
    assert output_cost_of(out_sym[0], out_cost[0], 2) == 3
    assert output_cost_of(out_sym[1], out_cost[1], 2) == 0
    assert output_cost_of(out_sym[2], out_cost[2], 2) == 0
    assert out_sym[0, :4].tolist() == [0, 3, 1, 2]
    assert out_cost[0, :4].tolist() == [0, 1, 2, 3]


def test_worked_example_edge_0_is_exact():
    sym, cost = worked_example()
    out_sym, out_cost, _ = tems.check_node(sym, cost)
    _, _, exact = brute_force(sym, cost)
    for eta in range(1, 64):
        got = output_cost_of(out_sym[0], out_cost[0], eta)
        if got is not None:
            assert got == exact[0, eta - 1]


# ties
def test_equal_minima_keep_the_lower_edge_first():
    sym, cost = row_of([{5: 7}, {5: 7}, {5: 7}, {5: 9}])
    min_cost, min_edge, _ = column_of(sym, cost)
    assert min_cost[:, 5].tolist() == [7, 7, 7]
    assert min_edge[:, 5].tolist() == [0, 1, 2]


def test_single_wins_a_tie_with_a_pair():
    # eta 3 as the single 5 on edge 2 or the pair {1, 2} at 2 + 3 on edges 0 and 1
    sym, cost = row_of([{1: 2}, {2: 3}, {3: 5}])
    _, _, column = column_of(sym, cost)
    assert column["q_cost"][3] == 5 and column["q_single"][3]
    assert column["q_path"][3].tolist() == [2, 2]
    # edge 2 is on Q's path, and its best way to 3 is the pair
    out_sym, out_cost, _ = tems.check_node(sym, cost)
    assert output_cost_of(out_sym[2], out_cost[2], 3) == 5
    assert output_cost_of(out_sym[0], out_cost[0], 3) == 5


def test_equal_cost_pairs_take_the_lower_a():
    # eta 7 as {1, 6} on edges 0 and 1, or {2, 5} on edges 2 and 3, both at 4
    sym, cost = row_of([{1: 1}, {6: 3}, {2: 2}, {5: 2}])
    _, _, column = column_of(sym, cost)
    assert column["q_cost"][7] == 4 and not column["q_single"][7]
    assert column["q_low"][7] == 1
    assert sorted(column["q_path"][7].tolist()) == [0, 1]


def test_two_pricings_of_one_pair_take_x1_plus_y2_on_a_tie():
    # a = 1 and b = 2 both cheapest on edge 0, x1 + y2 = 1 + 4 on edges {0, 2}, x2 + y1 = 3 + 2 on {1, 0}
    sym, cost = row_of([{1: 1, 2: 2}, {1: 3}, {2: 4}])
    min_cost, min_edge, column = column_of(sym, cost)
    assert min_edge[0, 1] == min_edge[0, 2] == 0
    assert column["q_cost"][3] == 5 and column["q_low"][3] == 1
    assert column["q_path"][3].tolist() == [0, 2]

    a = (min_cost[:2, 1], min_edge[:2, 1])
    b = (min_cost[:2, 2], min_edge[:2, 2])
    price, edge_a, edge_b = tems.price_pair(*a, *b)
    assert (price, edge_a, edge_b) == (5, 0, 2)


def test_two_pricings_of_one_pair_take_the_cheaper():
    sym, cost = row_of([{1: 1, 2: 2}, {1: 3}, {2: 5}])
    _, _, column = column_of(sym, cost)
    assert column["q_cost"][3] == 5
    assert column["q_path"][3].tolist() == [1, 0]


def test_r_avoids_e1_and_takes_the_lower_a_on_a_tie():
    # eta 3: the single 1 on edge 0 is Q, and without edge 0 the pairs {1, 2} on edges 1 and 2 and
    # {4, 7} on edges 3 and 4 tie at 6
    sym, cost = row_of([{3: 1, 1: 0, 2: 0}, {1: 2}, {2: 4}, {4: 3}, {7: 3}])
    _, _, column = column_of(sym, cost)
    assert column["q_cost"][3] == 1 and column["q_single"][3]
    assert column["q_path"][3].tolist() == [0, 0]
    assert column["r_cost"][3] == 6 and column["r_low"][3] == 1
    assert sorted(column["r_path"][3].tolist()) == [1, 2]


def test_r_prices_from_the_lists_after_removal():
    # a = 1 cheapest on edge 0 (e1 of eta 3), so R uses a's second entry on edge 1
    sym, cost = row_of([{3: 0, 1: 1}, {1: 2}, {2: 3}, {2: 9}])
    _, _, column = column_of(sym, cost)
    assert column["r_cost"][3] == 5
    assert sorted(column["r_path"][3].tolist()) == [1, 2]


def test_second_edge_of_a_pair_path_is_approximated():
    # Q(3) is {1, 2} on edges 0 and 1, and R avoids edge 2 (e1 at 9) but runs through both.
    # Edges 0 and 1 fall back to the single 9, although {1 on edge 0, 2 on edge 3} gives edge 1 a 6.
    sym, cost = row_of([{1: 1}, {2: 1}, {3: 9}, {2: 5}])
    min_cost, min_edge, column = column_of(sym, cost)
    assert column["q_cost"][3] == 2 and sorted(column["q_path"][3].tolist()) == [0, 1]
    assert column["r_cost"][3] == 2
    costs = tems.edge_costs(min_cost, min_edge, column, 4)
    assert costs[:, 3].tolist() == [9, 9, 2, 2]
    _, _, exact = brute_force(sym, cost)
    assert exact[:, 2].tolist() == [9, 6, 2, 2]


# saturation and absent values
def test_sums_saturate_and_an_absent_term_stays_absent():
    assert tems.saturated_sum(200, 100) == 255
    assert tems.saturated_sum(ABSENT, 0) == ABSENT
    assert tems.saturated_sum(0, ABSENT) == ABSENT
    assert tems.saturated_sum(255, 255) == 255


def test_single_at_255_beats_a_saturated_pair():
    sym, cost = row_of([{1: 200}, {2: 200}, {3: 255}], filler_cost=250)
    _, _, column = column_of(sym, cost)
    assert column["q_cost"][3] == 255 and column["q_single"][3]


def test_saturated_pairs_tie_to_the_lower_a():
    # eta 3 from {1, 2} at 150 + 150 and the single absent
    sym, cost = row_of([{1: 150}, {2: 150}, {4: 1}], filler_cost=250)
    _, _, column = column_of(sym, cost)
    assert column["q_cost"][3] == 255 and not column["q_single"][3]
    assert column["q_low"][3] == 1


def test_unreachable_deviation_costs_255():
    # no pair or single reaches eta 3 except through edge 0 and 1 together
    sym, cost = row_of([{1: 1}, {2: 1}, {4: 1}], filler_cost=250)
    costs = tems.edge_costs(*column_of(sym, cost), 3)
    assert costs[2, 3] == 2
    assert costs[0, 3] == 255 and costs[1, 3] == 255


# inputs the decoder produces
def test_shortened_vn_message_as_an_input():
    # the fixed message (symbol 0 at 0, 1 to 15 at 255) after multiplication by its coefficient
    rng = np.random.default_rng(11)
    sym, cost = random_rows(rng, 1, 5, 40)
    sym, cost = sym[0], cost[0]
    sym[2] = gf.MUL[np.arange(16), 37]
    cost[2] = [0] + [255] * 15
    out_sym, out_cost, found = tems.check_node(sym, cost)
    expected, _, _ = brute_force(sym, cost)
    for i in range(5):
        assert out_sym[i].tolist() == expected[i][0]
        assert out_cost[i].tolist() == expected[i][1]
    assert found.tolist() == [16] * 5


def test_flat_input_gets_exact_costs():
    # a punctured VN's edge is e1 of every deviation it offers, where step 4 is exact
    rng = np.random.default_rng(12)
    sym, cost = random_rows(rng, 30, 3, 30)
    cost[:, 0] = 0
    for row in range(30):
        min_cost, min_edge, column = column_of(sym[row], cost[row])
        costs = tems.edge_costs(min_cost, min_edge, column, 3)
        _, _, exact = brute_force(sym[row], cost[row])
        offered = sym[row, 0, 1:] ^ sym[row, 0, 0]
        assert np.all(min_edge[0, offered] == 0)
        assert np.array_equal(costs[0, offered], exact[0, offered - 1])


# brute force on random rows
@pytest.mark.parametrize(
    "dc, top_cost, rows",
    [(3, 6, 60), (3, 60, 40), (4, 4, 40), (5, 20, 30), (6, 3, 25), (8, 12, 10), (12, 255, 4), (24, 30, 2)],
)
def test_against_brute_force(dc, top_cost, rows):
    rng = np.random.default_rng(1000 + 31 * dc + top_cost)
    sym, cost = random_rows(rng, rows, dc, top_cost)
    if top_cost == 255:
        cost[..., 1:] = np.maximum(cost[..., 1:], 120)
    out_sym, out_cost, found = tems.check_node(sym, cost)
    assert np.all(found == 16)
    for row in range(rows):
        expected, table, exact = brute_force(sym[row], cost[row])
        min_cost, min_edge, column = column_of(sym[row], cost[row])
        for eta in range(1, 64):
            q, r, singles = table[eta]
            assert column["q_cost"][eta] == (q[0][0] if q else ABSENT)
            assert column["r_cost"][eta] == (r[0][0] if r else ABSENT)
            if q:
                assert set(column["q_path"][eta].tolist()) == q[1]
                assert column["q_single"][eta] == (q[0][1] == 0)
                assert column["q_low"][eta] == q[0][2]
            if r:
                assert set(column["r_path"][eta].tolist()) == r[1]
                assert column["r_low"][eta] == r[0][1]
        for i in range(dc):
            assert out_sym[row, i].tolist() == expected[i][0], (row, i)
            assert out_cost[row, i].tolist() == expected[i][1], (row, i)


def test_outputs_are_never_below_the_exact_cost():
    rng = np.random.default_rng(21)
    sym, cost = random_rows(rng, 20, 6, 8)
    for row in range(20):
        min_cost, min_edge, column = column_of(sym[row], cost[row])
        costs = tems.edge_costs(min_cost, min_edge, column, 6)
        _, _, exact = brute_force(sym[row], cost[row])
        assert np.all(costs[:, 1:] >= exact)
        # exact off Q's path and for e1
        for eta in range(1, 64):
            for i in range(6):
                if i not in column["q_path"][eta] or i == min_edge[0, eta]:
                    assert costs[i, eta] == exact[i, eta - 1]


# shapes and limits
def test_leading_axes_match_single_rows():
    rng = np.random.default_rng(5)
    sym, cost = random_rows(rng, 12, 7, 25)
    out_sym, out_cost, found = tems.check_node(sym.reshape(3, 4, 7, 16), cost.reshape(3, 4, 7, 16))
    assert out_sym.shape == (3, 4, 7, 16) and found.shape == (3, 4, 7)
    for row in range(12):
        one_sym, one_cost, _ = tems.check_node(sym[row], cost[row])
        assert np.array_equal(out_sym.reshape(12, 7, 16)[row], one_sym)
        assert np.array_equal(out_cost.reshape(12, 7, 16)[row], one_cost)


def test_outputs_are_well_formed_messages():
    rng = np.random.default_rng(6)
    sym, cost = random_rows(rng, 300, 17, 50)
    out_sym, out_cost, found = tems.check_node(sym, cost)
    assert np.all(found == 16)
    assert np.all(np.diff(out_cost, axis=-1) >= 0)
    assert np.all(out_cost[..., 0] == 0)
    assert np.all(np.sort(out_sym, axis=-1)[..., 1:] != np.sort(out_sym, axis=-1)[..., :-1])
    assert np.all((out_cost >= 0) & (out_cost <= 255))
    # the symbol of eta 0 always has cost 0
    z = sym[..., 0]
    beta = np.bitwise_xor.reduce(z, axis=-1)
    hard = beta[..., None] ^ z
    assert np.all(np.any((out_sym == hard[..., None]) & (out_cost == 0), axis=-1))


@pytest.mark.parametrize("dc", [2, 25])
def test_row_weight_outside_3_to_24_is_refused(dc):
    with pytest.raises(ValueError):
        tems.check_node(np.zeros((dc, 16), dtype=int), np.zeros((dc, 16), dtype=int))
