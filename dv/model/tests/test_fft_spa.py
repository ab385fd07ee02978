# Floating-point sum-product reference decoder
import numpy as np
import pytest

from klmodel import channel, code as codes, fft_spa, gf, galois_ref, qam


def test_check_node_equals_direct_convolution():
    rng = np.random.default_rng(81)
    coef = np.array([5, 33, 61])
    v2c = rng.random((4, 3, 64)) ** 4
    v2c /= v2c.sum(axis=-1, keepdims=True)
    out = fft_spa.check_node(v2c, coef)
    for frame in range(4):
        for k in range(3):
            i, j = [m for m in range(3) if m != k]
            # h_k a = h_i x + h_j y
            x, y = np.meshgrid(np.arange(64), np.arange(64), indexing="ij")
            a = gf.div(gf.mul(coef[i], x) ^ gf.mul(coef[j], y), coef[k])
            weights = np.outer(v2c[frame, i], v2c[frame, j])
            expected = np.bincount(a.ravel(), weights=weights.ravel(), minlength=64)
            assert np.allclose(out[frame, k], expected / expected.sum(), atol=1e-12)


def check_float_noise_free(this, frames, seed):
    words = galois_ref.random_codewords(this, frames, np.random.default_rng(seed))
    llr = np.where(channel.symbol_bits(words) == 1, -8.0, 8.0)
    llr[:, this.punctured_mask() | this.shortened_mask()] = 0.0
    decisions, iterations, weight = fft_spa.decode(this, llr, 10)
    assert np.array_equal(decisions, words)
    assert np.all(iterations == 1) and np.all(weight == 0)


def check_float_convergence(this, frames, ebn0, seed, errors):
    """Noisy frames over 20 iterations, of which at most errors may stay wrong."""
    rng = np.random.default_rng(seed)
    words = galois_ref.random_codewords(this, frames, rng)
    llr = channel.transmit(words, ebn0, channel.rate(this), rng)
    decisions, iterations, weight = fft_spa.decode(this, llr, 20)
    assert np.array_equal(weight, galois_ref.syndrome_weight(this, decisions))
    assert np.count_nonzero(np.any(decisions != words, axis=1)) <= errors
    assert iterations.max() > 1


def test_channel_probabilities():
    llr = np.array([[2.0, -1.0, 0.0, 0.5, -3.0, 1.0]])
    p = fft_spa.channel_probabilities(llr)
    bits = (np.arange(64)[:, None] >> np.arange(6)) & 1
    expected = np.prod(np.where(bits == 0, 1 / (1 + np.exp(-llr)), 1 / (1 + np.exp(llr))), axis=1)
    assert np.allclose(p[0], expected)


@pytest.mark.parametrize("name", ["n192_r12", "n384_r56"])
def test_noise_free_frames_decode_in_one_iteration(name):
    check_float_noise_free(codes.load(name), 4, 82)


def test_noisy_frames_converge():
    check_float_convergence(codes.load("n192_r12"), 60, 2.5, 83, 3)


def test_likelihoods_from_llrs_decode_as_the_llrs():
    this = codes.load("n384_r13")
    rng = np.random.default_rng(86)
    words = galois_ref.random_codewords(this, 6, rng)
    llr = channel.transmit(words, 1.0, channel.rate(this), rng)
    llr[:, this.punctured_mask()] = 0.0
    expected = fft_spa.decode(this, llr, 8)
    # the shortened VNs are pinned, so what they are given does not matter
    seen = fft_spa.decode_likelihoods(this, 3.0 * fft_spa.channel_probabilities(llr), 8)
    for want, got in zip(expected, seen):
        np.testing.assert_array_equal(got, want)
    assert expected[1].max() > 1


def test_exact_qam_likelihoods_converge():
    this = codes.load("n192_r12")
    rng = np.random.default_rng(87)
    words = galois_ref.random_codewords(this, 30, rng)
    es_n0 = qam.es_n0_from_ebn0(6.0, channel.rate(this))
    likelihoods = qam.symbol_likelihoods(qam.awgn(qam.modulate(words), es_n0, rng), es_n0)
    decisions, iterations, weight = fft_spa.decode_likelihoods(this, likelihoods, 20)
    assert np.array_equal(weight, galois_ref.syndrome_weight(this, decisions))
    assert np.count_nonzero(np.any(decisions != words, axis=1)) <= 2
    assert iterations.max() > 1


def test_likelihood_limits_are_checked():
    this = codes.load("n192_r12")
    with pytest.raises(ValueError):
        fft_spa.decode_likelihoods(this, np.zeros((this.n, 64)), 3)
    with pytest.raises(ValueError):
        fft_spa.decode_likelihoods(this, np.ones((this.n, 32)), 3)
