# 64-QAM constellation, channel and demapper outputs
import numpy as np
import pytest

from klmodel import channel, qam


def test_points_are_distinct_symmetric_and_of_unit_energy():
    points = qam.POINTS
    assert len(np.unique(np.round(points, 9))) == 64
    assert np.mean(np.abs(points) ** 2) == pytest.approx(1.0)
    assert qam.NORM == pytest.approx(np.sqrt(42.0))
    for image in (-points, np.conj(points), 1j * points):
        assert np.allclose(np.sort_complex(image), np.sort_complex(points))


def test_low_bits_choose_in_phase_and_high_bits_quadrature():
    labels = np.arange(64)
    levels = qam.POINTS * qam.NORM
    np.testing.assert_allclose(levels.real, qam.LEVEL_OF_GROUP[labels & 7])
    np.testing.assert_allclose(levels.imag, qam.LEVEL_OF_GROUP[labels >> 3])
    assert sorted(qam.LEVEL_OF_GROUP.tolist()) == [-7, -5, -3, -1, 1, 3, 5, 7]
    # label 0 sits at -7 - 7j, and bit 0 alone moves it one level in phase
    assert qam.POINTS[0] * qam.NORM == pytest.approx(-7 - 7j)
    assert qam.POINTS[1] * qam.NORM == pytest.approx(-5 - 7j)


def test_neighbours_differ_in_one_bit():
    step = 2.0 / qam.NORM
    pairs = 0
    for a in range(64):
        for b in range(a + 1, 64):
            if abs(abs(qam.POINTS[a] - qam.POINTS[b]) - step) < 1e-9:
                assert bin(a ^ b).count("1") == 1
                pairs += 1
    # 7 neighbour pairs in each of 8 rows and 8 columns
    assert pairs == 2 * 8 * 7


def test_labels_group_six_bits_lsb_first():
    bits = np.array([1, 0, 0, 0, 0, 1, 0, 1, 1, 0, 0, 0])
    np.testing.assert_array_equal(qam.labels_from_bits(bits), [0x21, 0x06])
    rng = np.random.default_rng(1)
    labels = rng.integers(0, 64, (3, 10))
    np.testing.assert_array_equal(qam.labels_from_bits(qam.bits_from_labels(labels)), labels)
    with pytest.raises(ValueError):
        qam.labels_from_bits(np.zeros(7))


def test_es_n0_follows_the_rate():
    assert qam.es_n0_from_ebn0(0.0, 0.5) == pytest.approx(10 * np.log10(3))
    assert qam.ebn0_from_es_n0(qam.es_n0_from_ebn0(2.5, 5 / 6), 5 / 6) == pytest.approx(2.5)


def test_noise_power_matches_es_n0():
    rng = np.random.default_rng(2)
    labels = rng.integers(0, 64, 200_000)
    sent = qam.modulate(labels)
    received = qam.awgn(sent, 12.0, rng)
    noise = np.mean(np.abs(received - sent) ** 2)
    assert 10 * np.log10(np.mean(np.abs(sent) ** 2) / noise) == pytest.approx(12.0, abs=0.05)


def test_likelihoods_sum_to_one_and_peak_at_the_nearest_point():
    rng = np.random.default_rng(3)
    received = qam.awgn(qam.modulate(rng.integers(0, 64, 1000)), 14.0, rng)
    p = qam.symbol_likelihoods(received, 14.0)
    assert p.shape == (1000, 64)
    np.testing.assert_allclose(p.sum(axis=-1), 1.0)
    nearest = np.argmin(np.abs(received[:, None] - qam.POINTS), axis=-1)
    np.testing.assert_array_equal(np.argmax(p, axis=-1), nearest)


def test_likelihoods_against_the_density():
    received = np.array([0.1 - 0.3j])
    n0 = 10 ** (-8.0 / 10)
    density = np.exp(-np.abs(received[0] - qam.POINTS) ** 2 / n0)
    np.testing.assert_allclose(qam.symbol_likelihoods(received, 8.0)[0], density / density.sum())


def test_costs_start_at_zero_and_saturate():
    rng = np.random.default_rng(4)
    received = qam.awgn(qam.modulate(rng.integers(0, 64, 500)), 20.0, rng)
    costs = qam.symbol_costs(received, 20.0)
    assert costs.dtype == np.uint8 and costs.shape == (500, 64)
    assert (costs.min(axis=-1) == 0).all()
    assert (costs == 255).any()


def test_costs_are_scaled_likelihood_ratios():
    rng = np.random.default_rng(6)
    received = qam.awgn(qam.modulate(rng.integers(0, 64, 500)), 3.0, rng)
    costs = qam.symbol_costs(received, 3.0)
    p = qam.symbol_likelihoods(received, 3.0)
    exact = qam.COST_SCALE * np.log(p.max(axis=-1, keepdims=True) / p)
    open_costs = costs < 255
    assert open_costs.mean() > 0.5
    np.testing.assert_allclose(costs[open_costs], np.rint(exact[open_costs]), atol=1e-9)
    assert (exact[~open_costs] >= 254.5).all()


@pytest.mark.parametrize("rounding", ["nearest", "down", "up"])
def test_cost_scale_and_rounding_are_arguments(rounding):
    received = np.array([0.05 + 0.02j, -0.4 + 0.9j])
    costs = qam.symbol_costs(received, 6.0, scale=3.5, rounding=rounding)
    metric = np.abs(received[:, None] - qam.POINTS) ** 2 * 10 ** 0.6
    relative = 3.5 * (metric - metric.min(axis=-1, keepdims=True))
    rounded = qam.ROUNDINGS[rounding](relative)
    np.testing.assert_array_equal(costs, np.clip(rounded, 0, 255))


def test_bit_llrs_are_max_log_and_favour_zero_when_positive():
    rng = np.random.default_rng(5)
    labels = rng.integers(0, 64, 300)
    received = qam.awgn(qam.modulate(labels), 10.0, rng)
    metric = np.abs(received[:, None] - qam.POINTS) ** 2 * 10.0
    bits = qam.bits_from_labels(np.arange(64)[:, None]).reshape(64, 6)
    for i in range(6):
        expected = metric[:, bits[:, i] == 1].min(axis=1) - metric[:, bits[:, i] == 0].min(axis=1)
        np.testing.assert_allclose(qam.max_log_llrs(received, 10.0)[:, i], expected)

    # noise-free points: each LLR's sign gives the sent bit
    quantized = qam.bit_llrs(qam.modulate(labels), 10.0)
    sent = qam.bits_from_labels(labels[:, None]).reshape(-1, 6)
    assert ((quantized > 0) == (sent == 0)).all()
    assert quantized.min() >= channel.LLR_IN_MIN and quantized.max() <= channel.LLR_IN_MAX


def test_bit_llrs_quantize_as_the_bpsk_channel():
    received = np.array([0.3 + 0.1j, -1.2 + 0.05j])
    for scale in (1.0, 2.0, 4.0):
        np.testing.assert_array_equal(
            qam.bit_llrs(received, 9.0, scale=scale), channel.quantize(qam.max_log_llrs(received, 9.0), scale)
        )


def test_noiseless_costs():
    costs = qam.noiseless_costs(np.array([0, 63, 17]))
    assert costs.dtype == np.uint8
    for row, label in zip(costs, (0, 63, 17)):
        assert row[label] == 0
        assert np.count_nonzero(row == 255) == 63
