# Symbol-cost decoding and the receive path of symbol-cost jobs
import numpy as np
import pytest

from klmodel import channel, code as codes, decoder, ems, galois_ref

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
