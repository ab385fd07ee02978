# Symbol-cost decoding and the receive path of symbol-cost jobs
import numpy as np
import pytest

from klmodel import channel, code as codes, decoder, ems, galois_ref, qam, ratematch

# EMS, punctured and shortened EMS, weight 3, and T-EMS with and without puncturing
DECODE_CASES = [
    ("n192_r12", 1.6),
    ("n384_r13", 1.0),
    ("w3_n192_r12", 1.6),
    ("t_n192_r12", 1.6),
    ("t_n384_r56_ps", 4.0),
]


def noisy_soft(this, frames, ebn0, seed):
    rng = np.random.default_rng(seed)
    words = galois_ref.random_codewords(this, frames, rng)
    llr = channel.transmit(words, ebn0, channel.rate(this), rng)
    return channel.plain_soft(this, channel.quantize(llr))


@pytest.mark.parametrize("name, ebn0", DECODE_CASES)
def test_costs_from_llrs_decode_as_the_llrs(name, ebn0):
    this = codes.load(name)
    soft = noisy_soft(this, 8, ebn0, seed=len(name))
    offset = this.job_offset(3)
    expected = decoder.decode(this, soft, 8, offset)
    seen = decoder.decode_costs(this, ems.intrinsic(soft), 8, offset)
    for want, got in zip(expected, seen):
        np.testing.assert_array_equal(got, want)

    # the frames must not all stop in the first iteration, or the test shows little
    assert expected[1].max() > 1


def test_costs_from_wide_llrs_decode_as_the_llrs():
    # Soft LLRs after combining reach 127, so some intrinsic costs saturate at 255
    this = codes.load("n192_r12")
    rng = np.random.default_rng(5)
    soft = rng.integers(-127, 128, (4, this.n, 6))
    for want, got in zip(decoder.decode(this, soft, 3, 2), decoder.decode_costs(this, ems.intrinsic(soft), 3, 2)):
        np.testing.assert_array_equal(got, want)
    assert (ems.intrinsic(soft) == 255).any()


def test_trace_of_costs_matches_llrs():
    this = codes.load("w3_n192_r12")
    soft = noisy_soft(this, 2, 1.4, seed=9)
    *_, want = decoder.decode(this, soft, 3, 3, trace=True)
    *_, got = decoder.decode_costs(this, ems.intrinsic(soft), 3, 3, trace=True)
    for frame_want, frame_got in zip(want, got):
        assert len(frame_want) == len(frame_got)
        for step_want, step_got in zip(frame_want, frame_got):
            np.testing.assert_array_equal(step_got["decisions"], step_want["decisions"])
            for layer_want, layer_got in zip(step_want["layers"], step_got["layers"]):
                for part_want, part_got in zip(layer_want["c2v"], layer_got["c2v"]):
                    np.testing.assert_array_equal(part_got, part_want)


def test_one_frame_of_costs_takes_two_axes():
    this = codes.load("n192_r12")
    costs = ems.intrinsic(noisy_soft(this, 1, 1.6, seed=3))
    single = decoder.decode_costs(this, costs[0], 5, 3)
    batch = decoder.decode_costs(this, costs, 5, 3)
    for want, got in zip(batch, single):
        np.testing.assert_array_equal(got, want)


def test_shortened_vns_ignore_their_costs():
    this = codes.load("n384_r56")
    costs = ems.intrinsic(noisy_soft(this, 4, 4.0, seed=4))
    rng = np.random.default_rng(4)
    changed = costs.copy()
    shortened = this.shortened_mask()
    changed[:, shortened] = rng.integers(0, 256, changed[:, shortened].shape)
    want = decoder.decode_costs(this, costs, 6, 3)
    got = decoder.decode_costs(this, changed, 6, 3)
    for part_want, part_got in zip(want, got):
        np.testing.assert_array_equal(part_got, part_want)
    assert not got[0][:, shortened].any()


def test_cost_limits_are_checked():
    this = codes.load("n192_r12")
    costs = np.zeros((this.n, 64), dtype=np.int64)
    with pytest.raises(ValueError):
        decoder.decode_costs(this, costs + 256, 3, 3)
    with pytest.raises(ValueError):
        decoder.decode_costs(this, costs - 1, 3, 3)
    with pytest.raises(ValueError):
        decoder.decode_costs(this, costs[:, :32], 3, 3)
    with pytest.raises(ValueError):
        decoder.decode_costs(this, costs.astype(float), 3, 3)
    with pytest.raises(ValueError):
        decoder.decode_costs(this, costs, 0, 3)


def rx_costs_by_loop(this, rv, received):
    """Each received symbol's six bits walked through the bit buffer one by one."""
    bits = ratematch.buffer_bits(this)
    costs = [[0] * 64 for _ in range(this.n)]
    for j, symbol_costs in enumerate(received):
        places = [int(bits[(this.k0[rv] + 6 * j + i) % this.buf_len]) for i in range(6)]
        vn = places[0] // 6
        assert places == [6 * vn + i for i in range(6)]
        for label in range(64):
            costs[vn][label] = min(costs[vn][label] + int(symbol_costs[label]), 255)
    return np.array(costs)


@pytest.mark.parametrize(
    "name, rv, laps",
    [("n192_r12", 1, 2.5), ("n384_r13", 2, 3.2), ("t_n384_r56_ps", 3, 0.4), ("w3_z64", 0, 1.0)],
)
def test_rx_costs_against_a_loop(name, rv, laps):
    this = codes.load(name)
    length = this.n - this.punct - this.shorten
    e_sym = int(laps * length)
    rng = np.random.default_rng(e_sym)
    # costs near the top make repeats saturate
    received = rng.integers(0, 256, (e_sym, 64))
    received[rng.random(e_sym) < 0.5] //= 8
    seen = ratematch.rx_costs(this, rv, ratematch.pack_costs(received))
    np.testing.assert_array_equal(seen, rx_costs_by_loop(this, rv, received))

    unsent = this.punctured_mask() | this.shortened_mask()
    assert not seen[unsent].any()
    if laps > 1:
        assert (seen == 255).any()


def test_rx_costs_of_a_short_job_leave_the_rest_at_zero():
    this = codes.load("n192_r12")
    received = np.full((5, 64), 9)
    seen = ratematch.rx_costs(this, 2, ratematch.pack_costs(received))
    start = this.k0[2] // 6
    assert (seen[start : start + 5] == 9).all()
    assert np.count_nonzero(seen.any(axis=1)) == 5


def test_rx_costs_wrap_at_the_buffer_end():
    this = codes.load("n384_r13")
    length = this.n - this.punct - this.shorten
    received = np.zeros((length + 2, 64), dtype=np.int64)
    received[:, 0] = np.arange(length + 2) % 200 + 1
    seen = ratematch.rx_costs(this, 3, ratematch.pack_costs(received))
    start = this.k0[3] // 6
    first = ratematch.buffer_symbols(this)[start]
    wrapped = ratematch.buffer_symbols(this)[0]
    assert seen[first, 0] == received[0, 0] + received[length, 0]
    assert seen[wrapped, 0] == received[length - start, 0]


def test_rx_costs_refuse_an_unaligned_rv():
    this = codes.load("n288_r23")
    assert ratematch.aligned(this, 0)
    for rv in (1, 2, 3):
        assert not ratematch.aligned(this, rv)
        with pytest.raises(ValueError):
            ratematch.rx_costs(this, rv, bytes(64))
    with pytest.raises(ValueError):
        ratematch.rx_costs(this, 0, bytes(65))


@pytest.mark.parametrize(
    "name, rv, laps",
    [("n192_r12", 0, 1.0), ("n384_r13", 1, 1.0), ("w3_z64", 2, 1.5), ("t_n384_r56_ps", 3, 1.0), ("w3_c1", 1, 2.0)],
)
def test_noiseless_costs_of_encoded_words_decode_in_one_iteration(name, rv, laps):
    this = codes.load(name)
    rng = np.random.default_rng(rv)
    words = galois_ref.random_codewords(this, 3, rng)
    e_sym = int(laps * (this.n - this.punct - this.shorten))
    costs = []
    for word in words:
        sent = ratematch.unpack_bits(ratematch.tx(this, rv, 6 * e_sym, word), 6 * e_sym)
        labels = qam.labels_from_bits(sent)
        costs.append(ratematch.rx_costs(this, rv, ratematch.pack_costs(qam.noiseless_costs(labels))))

    decisions, iterations, weight = decoder.decode_costs(this, np.array(costs), 5, this.job_offset(3))
    np.testing.assert_array_equal(decisions, words)
    assert (iterations == 1).all() and (weight == 0).all()
    assert not galois_ref.syndrome(this, decisions).any()
