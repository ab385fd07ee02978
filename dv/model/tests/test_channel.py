# Channel and input quantizer
import numpy as np

from klmodel import channel, code


def test_noise_free_signs_and_rate():
    this = code.load("n384_r13")
    assert channel.rate(this) == 6 * (this.k - this.shorten) / this.buf_len
    assert channel.rate(this, e_bits=1000) == 6 * (this.k - this.shorten) / 1000
    symbols = np.array([[0, 63, 5]])
    llr = channel.awgn_llr(channel.symbol_bits(symbols), 200.0, 0.5, np.random.default_rng(0))
    assert np.array_equal(llr > 0, channel.symbol_bits(symbols) == 0)


def test_llr_statistics():
    rng = np.random.default_rng(1)
    ebn0, rate = 2.0, 0.5
    llr = channel.awgn_llr(np.zeros(200_000, dtype=int), ebn0, rate, rng)
    mean = 4 * rate * 10 ** (ebn0 / 10)
    assert abs(llr.mean() - mean) < 0.02 * mean
    assert abs(llr.var() - 2 * mean) < 0.03 * 2 * mean


def test_quantizer():
    q = channel.quantize(np.array([-100.0, -16.25, -0.2, 0.0, 0.26, 7.6, 15.4, 100.0]), scale=2.0)
    assert q.tolist() == [-32, -32, 0, 0, 1, 15, 31, 31]
    assert q.dtype.kind == "i"


def test_plain_soft_zeroes_unsent_symbols():
    this = code.load("n384_r56")
    soft = channel.plain_soft(this, np.full((2, this.n, 6), -5))
    unsent = this.punctured_mask() | this.shortened_mask()
    assert np.all(soft[:, unsent] == 0)
    assert np.all(soft[:, ~unsent] == -5)
