# Test codes, commit checks, H and syndromes against galois
import numpy as np
import pytest

from klmodel import code as codes
from klmodel import galois_ref
from klmodel.code import Code

GF = galois_ref.GF
GOOD = ["n192_r12", "n384_r13", "n384_r56", "n288_r23"]
SHAPES = {
    "n192_r12": (32, 6, 3, 4),
    "n384_r13": (64, 6, 4, 3),
    "n384_r56": (16, 24, 4, 12),
    "n288_r23": (48, 6, 2, 6),
}


def spec_h(this):
    """H written out from the entry rule: row r*Z+i meets VN c*Z+(i+s) mod Z."""
    h = GF.Zeros((this.mb * this.z, this.n))
    for row, col, shift, coef in this.entries:
        for i in range(this.z):
            h[row * this.z + i, col * this.z + (i + shift) % this.z] = coef
    return h


@pytest.mark.parametrize("name", codes.names())
def test_commit_reason(name):
    assert codes.load(name).check() == codes.expected_reason(name)


def test_every_reason_has_an_illegal_code():
    reasons = {codes.expected_reason(name) for name in codes.names() if name.startswith("bad_")}
    assert reasons == set(range(codes.DIMENSIONS, codes.RATE_MATCH + 1)) | {codes.CHECK_NODE}


@pytest.mark.parametrize("name", GOOD)
def test_test_code_shapes(name):
    this = codes.load(name)
    z, nb, mb, row_weight = SHAPES[name]
    assert (this.z, this.nb, this.mb) == (z, nb, mb)
    assert np.all(np.count_nonzero(np.asarray(this.H()), axis=1) == row_weight)
    assert len(this.entries) == 2 * nb


def test_rate_matching_settings_are_covered():
    loaded = [codes.load(name) for name in GOOD]
    assert sum(this.punct > 0 for this in loaded) >= 2
    assert sum(this.shorten > 0 for this in loaded) >= 2
    for this in loaded:
        assert len(set(this.k0)) == 4
        assert all(0 <= value < this.buf_len for value in this.k0)


def test_throughput_code_keeps_unequal_parity_pairs():
    this = codes.load("n192_r12")
    for col in range(this.nb - this.mb, this.nb):
        pair = [coef for _, c, _, coef in this.entries if c == col]
        assert pair[0] != pair[1]
    assert this.weights != [1] * this.mb


@pytest.mark.parametrize("name", GOOD)
def test_h_matches_the_entry_rule(name):
    this = codes.load(name)
    assert np.array_equal(this.H(), np.asarray(spec_h(this)))


@pytest.mark.parametrize("name", GOOD)
def test_weights_and_closing_value(name):
    # the weighted row sum of the parity part keeps only the last parity column, times D
    this = codes.load(name)
    h = spec_h(this)
    z, first = this.z, this.k
    for k in range(0, z, 7):
        total = GF.Zeros(this.n)
        for row in range(this.mb):
            total += GF(this.weights[row]) * h[row * z + k]
        parity = total[first:].reshape(this.mb, z)
        assert np.all(parity[:-1] == 0)
        assert parity[-1, k] == this.closing
    assert this.weights[0] == 1


@pytest.mark.parametrize("name", GOOD)
def test_codewords_and_syndromes(name):
    this = codes.load(name)
    rng = np.random.default_rng(11)
    words = galois_ref.random_codewords(this, 8, rng)
    assert np.all(words[:, this.k - this.shorten : this.k] == 0)
    assert np.all(spec_h(this) @ GF(words.T) == 0)
    assert np.all(this.syndrome_weight(words) == 0)

    noisy = words.copy()
    flips = rng.integers(0, 3, noisy.shape) == 0
    noisy[flips] ^= rng.integers(1, 64, np.count_nonzero(flips))
    expected = np.asarray(spec_h(this) @ GF(noisy.T)).T
    assert np.array_equal(this.syndrome(noisy), expected)
    assert np.array_equal(this.syndrome_weight(noisy), np.count_nonzero(expected, axis=1))


def test_fields_must_fit_their_registers():
    good = codes.load("n192_r12")
    with pytest.raises(ValueError):
        Code(good.z, good.nb, good.mb, good.entries[:-1])
    with pytest.raises(ValueError):
        Code(good.z, good.nb, good.mb, [(0, 0, 0, 64)] + good.entries[1:])
    with pytest.raises(ValueError):
        Code(good.z, good.nb, good.mb, good.entries, k0=(0, 4096, 0, 0))


def test_first_failing_reason_wins():
    # a zero coefficient and a broken parity shape: ENTRY comes before PARITY
    this = codes.load("bad_parity_shape").to_dict()
    this["entries"][0][3] = 0
    assert Code.from_dict(this).check() == codes.ENTRY
    # rate 6/7 and Z = 40 are both DIMENSIONS
    wide = codes.load("bad_dimensions_rate67").to_dict()
    wide["z"] = 40
    assert Code.from_dict(wide).check() == codes.DIMENSIONS
