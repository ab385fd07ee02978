# Layered fixed-point decoder: schedule, convergence, syndromes and trace
import numpy as np
import pytest

from klmodel import channel, code as codes, decoder, ems, gf, galois_ref, tems

GOOD = ["n192_r12", "n384_r13", "n384_r56", "n288_r23"]


def noise_free(this, words):
    soft = np.where(channel.symbol_bits(words) == 1, -32, 31)
    return channel.plain_soft(this, soft)


def noisy_frames(this, frames, ebn0, seed):
    rng = np.random.default_rng(seed)
    words = galois_ref.random_codewords(this, frames, rng)
    llr = channel.transmit(words, ebn0, channel.rate(this), rng)
    return words, channel.plain_soft(this, channel.quantize(llr))


def decode_by_edges(this, llr, iter_limit, offset, icost=None):
    """One frame, edge by edge from the expanded H, as the schedule is written. The message
    of an edge reads every other edge of its VN, one for weight 2 and two for weight 3.
    Intrinsic costs, when given, take the place of the LLRs."""
    h = this.H()
    z = this.z
    if icost is None:
        icost = ems.intrinsic(llr)
    shortened = this.shortened_mask()
    checks_of_vn = {v: np.flatnonzero(h[:, v]).tolist() for v in range(this.n)}
    stored = {}
    blank = (np.arange(16), np.zeros(16, dtype=int), 16)

    def message(check, v):
        found = stored.get((check, v))
        return (blank, True) if found is None else (found, False)

    for iteration in range(1, iter_limit + 1):
        for layer in range(this.mb):
            checks = range(layer * z, (layer + 1) * z)
            # a row's entries are in column order, which is VN order within the row
            edges = [(check, v) for check in checks for v in np.flatnonzero(h[check])]
            syms, costs = [], []
            for check, v in edges:
                others = [message(c, v) for c in checks_of_vn[v] if c != check]
                (first, first_uniform) = others[0]
                second = None
                if len(others) == 2:
                    second = (*others[1][0], others[1][1])
                sym, cost, _ = ems.vn_message(
                    icost[v], *first, first_uniform, shortened[v], offset, second=second
                )
                syms.append(gf.mul(sym, h[check, v]))
                costs.append(cost)
            dc = len(edges) // z
            syms = np.array(syms).reshape(z, dc, 16)
            costs = np.array(costs).reshape(z, dc, 16)
            if this.kind == codes.TEMS:
                out = tems.check_node(syms, costs)
            else:
                out = ems.check_node(syms, costs, offset)
            for index, (check, v) in enumerate(edges):
                k = index % dc
                row = index // dc
                stored[(check, v)] = (gf.div(out[0][row, k], h[check, v]), out[1][row, k], out[2][row, k])
        decisions = np.zeros(this.n, dtype=int)
        for v in range(this.n):
            parts = [stored[(c, v)] for c in checks_of_vn[v]]
            third = (*parts[2], False) if len(parts) == 3 else None
            decisions[v] = ems.decision(icost[v], *parts[0], False, *parts[1], False, shortened[v], offset, third)
        weight = int(np.count_nonzero(this.syndrome(decisions)))
        if weight == 0 or iteration == iter_limit:
            return decisions, iteration, weight


def check_one_iteration(this, frames, seed, offsets):
    words = galois_ref.random_codewords(this, frames, np.random.default_rng(seed))
    for offset in offsets:
        decisions, iterations, weight = decoder.decode(this, noise_free(this, words), 10, offset)
        assert np.all(iterations == 1)
        assert np.all(weight == 0)
        assert np.array_equal(decisions, words)


def check_against_edges(this, soft, iter_limit, offset):
    decisions, iterations, weight = decoder.decode(this, soft, iter_limit, offset)
    for frame in range(len(soft)):
        expected = decode_by_edges(this, soft[frame], iter_limit, offset)
        assert np.array_equal(decisions[frame], expected[0])
        assert iterations[frame] == expected[1]
        assert weight[frame] == expected[2]


def check_early_stop(this, soft, limit, offset, step):
    """Syndrome weights, early stop and pinned shortened symbols of a batch, and every step-th
    frame decoded alone against the batch. Returns the iteration counts."""
    decisions, iterations, weight = decoder.decode(this, soft, limit, offset)
    assert np.array_equal(weight, galois_ref.syndrome_weight(this, decisions))
    assert np.all((weight == 0) | (iterations == limit))
    assert np.all(decisions[:, this.shortened_mask()] == 0)
    # frames decoded alone agree with the batch, whatever their iteration counts
    assert len(set(iterations.tolist())) > 1
    for frame in range(0, len(soft), step):
        alone = decoder.decode(this, soft[frame : frame + 1], limit, offset)
        assert np.array_equal(alone[0][0], decisions[frame])
        assert alone[1][0] == iterations[frame] and alone[2][0] == weight[frame]
    return iterations


@pytest.mark.parametrize("name", GOOD)
def test_noise_free_frames_decode_in_one_iteration(name):
    check_one_iteration(codes.load(name), 6, 21, (1, 3, 12))


@pytest.mark.parametrize(
    "name, ebn0, frames",
    [
        ("n192_r12", 2.0, 2),
        pytest.param("n384_r56", 3.5, 3, marks=pytest.mark.slow),
        pytest.param("n384_r13", 2.0, 3, marks=pytest.mark.slow),
        pytest.param("n288_r23", 2.4, 3, marks=pytest.mark.slow),
    ],
)
def test_batch_matches_edge_by_edge_schedule(name, ebn0, frames):
    this = codes.load(name)
    _, soft = noisy_frames(this, frames, ebn0, 31)
    check_against_edges(this, soft, 4, 3)


@pytest.mark.parametrize("name", GOOD)
def test_syndrome_weight_and_early_stop(name):
    this = codes.load(name)
    ebn0 = {"n192_r12": 2.0, "n384_r13": 2.5, "n384_r56": 3.8, "n288_r23": 2.6}[name]
    _, soft = noisy_frames(this, 24, ebn0, 41)
    limit = 6
    iterations = check_early_stop(this, soft, limit, 3, 8)
    assert np.all((iterations >= 1) & (iterations <= limit))


def test_shortened_symbols_are_pinned():
    this = codes.load("n288_r23")
    words = galois_ref.random_codewords(this, 2, np.random.default_rng(51))
    soft = noise_free(this, words)
    soft[:, this.shortened_mask()] = -32
    decisions, iterations, weight = decoder.decode(this, soft, 5, 3)
    assert np.array_equal(decisions, words)
    assert np.all(iterations == 1)


def test_first_iteration_uses_uniform_messages():
    this = codes.load("n192_r12")
    words, soft = noisy_frames(this, 2, 1.5, 61)
    offset = 40
    _, _, _, trace = decoder.decode(this, soft, 2, offset, trace=True)
    first = trace[0][0]["layers"]
    icost = ems.intrinsic(soft[0])
    # layer 0 sees every other edge unprocessed, so its messages come from the intrinsic costs alone
    assert np.all(first[0]["uniform"])
    vn = first[0]["vn"]
    sym, cost, _ = ems.vn_message(icost[vn], np.zeros(vn.shape + (16,), int), np.zeros(vn.shape + (16,), int),
                                  np.full(vn.shape, 16), True, False, offset)
    assert np.array_equal(first[0]["v2c"][0], sym)
    assert np.array_equal(first[0]["v2c"][1], cost)
    assert np.array_equal(sym[..., 0], np.argmin(icost[vn], axis=-1))
    # in layer 1 only the edges whose other edge is in row 0 see a real message
    cols = [c for r, c, _, _ in this.entries if r == 1]
    other_rows = [[r for r, c, _, _ in this.entries if c == col and r != 1][0] for col in cols]
    assert first[1]["uniform"].tolist() == [row != 0 for row in other_rows]
    assert not np.any(trace[0][1]["layers"][0]["uniform"])


def test_trace_matches_result():
    this = codes.load("n384_r13")
    words, soft = noisy_frames(this, 3, 1.0, 71)
    decisions, iterations, weight, trace = decoder.decode(this, soft, 5, 3, trace=True)
    for frame in range(3):
        assert len(trace[frame]) == iterations[frame]
        last = trace[frame][-1]
        assert np.array_equal(last["decisions"], decisions[frame])
        assert last["weight"] == weight[frame]
        for layer in last["layers"]:
            sym, cost, found = layer["c2v"]
            for z_row in range(0, this.z, 13):
                for k in range(sym.shape[1]):
                    assert len(set(sym[z_row, k].tolist())) == 16
                    assert cost[z_row, k, 0] == 0 and np.all(np.diff(cost[z_row, k]) >= 0)
                    assert 1 <= found[z_row, k] <= 16


def test_limits_are_checked():
    this = codes.load("n192_r12")
    with pytest.raises(ValueError):
        decoder.decode(this, np.zeros((1, this.n, 6), int), 0, 3)
    with pytest.raises(ValueError):
        decoder.decode(this, np.zeros((1, this.n, 6), int), 31, 3)
    with pytest.raises(ValueError):
        decoder.decode(this, np.full((1, this.n, 6), 128), 5, 3)
    with pytest.raises(ValueError):
        decoder.decode(this, np.full((1, this.n, 6), 1.5), 5, 3)
