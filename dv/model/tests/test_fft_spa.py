# Floating-point sum-product reference decoder
import numpy as np
import pytest

from klmodel import channel, code as codes, fft_spa, gf, galois_ref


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


def test_channel_probabilities():
    llr = np.array([[2.0, -1.0, 0.0, 0.5, -3.0, 1.0]])
    p = fft_spa.channel_probabilities(llr)
    bits = (np.arange(64)[:, None] >> np.arange(6)) & 1
    expected = np.prod(np.where(bits == 0, 1 / (1 + np.exp(-llr)), 1 / (1 + np.exp(llr))), axis=1)
    assert np.allclose(p[0], expected)


@pytest.mark.parametrize("name", ["n192_r12", "n384_r56"])
def test_noise_free_frames_decode_in_one_iteration(name):
    this = codes.load(name)
    words = galois_ref.random_codewords(this, 4, np.random.default_rng(82))
    llr = np.where(channel.symbol_bits(words) == 1, -8.0, 8.0)
    llr[:, this.punctured_mask() | this.shortened_mask()] = 0.0
    decisions, iterations, weight = fft_spa.decode(this, llr, 10)
    assert np.array_equal(decisions, words)
    assert np.all(iterations == 1) and np.all(weight == 0)


def test_noisy_frames_converge():
    this = codes.load("n192_r12")
    rng = np.random.default_rng(83)
    words = galois_ref.random_codewords(this, 60, rng)
    llr = channel.transmit(words, 2.5, channel.rate(this), rng)
    decisions, iterations, weight = fft_spa.decode(this, llr, 20)
    assert np.array_equal(weight, galois_ref.syndrome_weight(this, decisions))
    assert np.count_nonzero(np.any(decisions != words, axis=1)) <= 3
    assert iterations.max() > 1
