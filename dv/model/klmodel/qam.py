"""Gray-labelled 64-QAM over AWGN, and the demapper outputs that the block takes."""

import numpy as np

from . import channel, gf

BITS = gf.BITS
POINTS_PER_AXIS = 8
AXIS_BITS = 3
COST_MAX = 255

# Cost steps per natural-log unit. The bit-LLR input has 2 steps per unit, and
# its intrinsic cost is the sum of the flipped bits' LLRs, so 2 keeps both
# kinds of job on one scale and one CNP_OFFSET.
COST_SCALE = 2.0
COST_ROUNDING = "nearest"
ROUNDINGS = {"nearest": np.rint, "down": np.floor, "up": np.ceil}

# Label bits 0 to 2 choose the in-phase level and bits 3 to 5 the quadrature
# level. Each group is Gray coded onto the levels -7, -5, ..., 7, so the group
# g sits at level index k with k ^ (k >> 1) == g.
_INDEX = np.arange(POINTS_PER_AXIS)
_GRAY = _INDEX ^ (_INDEX >> 1)
LEVEL_OF_GROUP = np.empty(POINTS_PER_AXIS, dtype=np.int64)
LEVEL_OF_GROUP[_GRAY] = 2 * _INDEX - (POINTS_PER_AXIS - 1)

_LABELS = np.arange(gf.SIZE)
_LABEL_BITS = (_LABELS[:, None] >> np.arange(BITS)) & 1
_RAW = LEVEL_OF_GROUP[_LABELS & 7] + 1j * LEVEL_OF_GROUP[_LABELS >> AXIS_BITS]
NORM = np.sqrt(np.mean(np.abs(_RAW) ** 2))
POINTS = _RAW / NORM


def labels_from_bits(bits):
    """Labels of consecutive 6-bit groups, bit i of label j being bit 6j + i."""
    bits = np.asarray(bits, dtype=np.int64)
    if bits.shape[-1] % BITS:
        raise ValueError("the bit count must be a multiple of 6")
    groups = bits.reshape(bits.shape[:-1] + (-1, BITS))
    return (groups << np.arange(BITS)).sum(axis=-1)


def bits_from_labels(labels):
    labels = np.asarray(labels, dtype=np.int64)
    bits = (labels[..., None] >> np.arange(BITS)) & 1
    return bits.reshape(labels.shape[:-1] + (-1,))


def modulate(labels):
    return POINTS[np.asarray(labels, dtype=np.int64)]


def es_n0_from_ebn0(ebn0_db, code_rate):
    """Es/N0 in dB of 64-QAM at Eb/N0 in dB, for code_rate information bits per sent bit."""
    return ebn0_db + 10.0 * np.log10(BITS * code_rate)


def ebn0_from_es_n0(es_n0_db, code_rate):
    return es_n0_db - 10.0 * np.log10(BITS * code_rate)


def noise_density(es_n0_db):
    """N0 for points of unit average energy."""
    return 10.0 ** (-np.asarray(es_n0_db, dtype=np.float64) / 10.0)


def awgn(points, es_n0_db, rng):
    """Points plus circular Gaussian noise of N0 / 2 per dimension."""
    points = np.asarray(points)
    deviation = np.sqrt(noise_density(es_n0_db) / 2.0)
    noise = rng.standard_normal(points.shape) + 1j * rng.standard_normal(points.shape)
    return points + deviation * noise


def _distances(received, es_n0_db):
    """|y - x_a|^2 / N0 for every label, shape (..., 64)."""
    received = np.asarray(received, dtype=np.complex128)
    return np.abs(received[..., None] - POINTS) ** 2 / noise_density(es_n0_db)


def symbol_likelihoods(received, es_n0_db):
    """Exact a-posteriori probabilities of the 64 labels, equal priors, each symbol summing to 1."""
    metric = _distances(received, es_n0_db)
    weight = np.exp(-(metric - metric.min(axis=-1, keepdims=True)))
    return weight / weight.sum(axis=-1, keepdims=True)


def symbol_costs(received, es_n0_db, scale=COST_SCALE, rounding=COST_ROUNDING):
    """Quantized demapper output (..., 64) uint8: -ln P scaled, the best label at 0, saturated at 255."""
    metric = _distances(received, es_n0_db)
    relative = metric - metric.min(axis=-1, keepdims=True)
    costs = ROUNDINGS[rounding](relative * scale)
    return np.clip(costs, 0, COST_MAX).astype(np.uint8)


def max_log_llrs(received, es_n0_db):
    """Float max-log bit LLRs (..., 6), positive favouring 0."""
    metric = _distances(received, es_n0_db)
    ones = _LABEL_BITS.T.astype(bool)
    best_one = np.where(ones, metric[..., None, :], np.inf).min(axis=-1)
    best_zero = np.where(~ones, metric[..., None, :], np.inf).min(axis=-1)
    return best_one - best_zero


def bit_llrs(received, es_n0_db, scale=channel.SCALE):
    """Max-log bit LLRs (..., 6) quantized to the 6-bit input of a bit-LLR job.

    Reshaped to one axis they are the job's LLR stream, since bit i of label j
    is rate-matched bit 6j + i.
    """
    return channel.quantize(max_log_llrs(received, es_n0_db), scale)


def noiseless_costs(labels):
    """Costs (..., 64) uint8 with 0 for the sent label and 255 for every other."""
    labels = np.asarray(labels, dtype=np.int64)
    return np.where(_LABELS == labels[..., None], 0, COST_MAX).astype(np.uint8)
