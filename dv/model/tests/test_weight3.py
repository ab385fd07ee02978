# Codes with information columns of weight 3: test codes, refusals, decoder, float reference and registers
import hashlib

import numpy as np
import pytest

from klmodel import channel, decoder, ems, encoder, galois_ref, hist, job, ratematch
from klmodel import code as codes
from klmodel.code import Code
from test_code import spec_h
from test_decoder import check_against_edges, check_early_stop, check_one_iteration, noisy_frames
from test_fft_spa import check_float_convergence, check_float_noise_free
from test_job import noise_free_llrs, program

GF = galois_ref.GF
WEIGHT3 = ["w3_n192_r12", "w3_n384_r13", "w3_mixed_rw12", "w3_c1", "w3_z64"]
RELEASE_1_0 = ["n192_r12", "n384_r13", "n384_r56", "n288_r23"]

# Z, nb, mb, entries, information columns of weight 3
SHAPES = {
    "w3_n192_r12": (32, 6, 3, 15, 3),
    "w3_n384_r13": (32, 12, 8, 28, 4),
    "w3_mixed_rw12": (16, 24, 8, 56, 8),
    "w3_c1": (16, 24, 6, 66, 18),
    "w3_z64": (64, 6, 3, 14, 2),
}


def column_weights(this):
    return np.bincount([col for _, col, _, _ in this.entries], minlength=this.nb)


def row_weights(this):
    return np.bincount([row for row, _, _, _ in this.entries], minlength=this.mb)


def edited(base, drop=(), add=(), count=None):
    entries = [entry for number, entry in enumerate(base.entries) if number not in drop] + list(add)
    data = dict(base.to_dict(), entries=sorted(entries))
    data.pop("count", None)
    if count is not None:
        data["count"] = count
    return Code.from_dict(data)


# test codes
@pytest.mark.parametrize("name", WEIGHT3)
def test_code_shapes(name):
    this = codes.load(name)
    z, nb, mb, entries, heavy = SHAPES[name]
    assert (this.z, this.nb, this.mb) == (z, nb, mb)
    assert this.check() == codes.ACCEPTED
    assert len(this.entries) == this.count == this.entry_count == entries
    weights = column_weights(this)
    assert np.count_nonzero(weights[: nb - mb] == 3) == heavy
    assert np.all(weights[nb - mb :] == 2)
    assert np.all((row_weights(this) >= 3) & (row_weights(this) <= 12))
    assert np.array_equal(np.count_nonzero(np.asarray(this.H()), axis=1), np.repeat(row_weights(this), z))


def test_codes_of_the_review_and_the_budget():
    small = codes.load("w3_n192_r12")
    assert small.n == 192 and small.k * 2 == small.n
    assert np.all(row_weights(small) == 5) and sum(row_weights(small)) * small.z == 480

    review = codes.load("w3_c1")
    assert review.n == 384 and np.all(row_weights(review) == 11)
    assert len(review.entries) == 66
    first = {col for row, col, _, _ in review.entries if row == 0}
    last = {col for row, col, _, _ in review.entries if row == review.mb - 1}
    assert first & last == {review.nb - 1}

    mixed = codes.load("w3_mixed_rw12")
    assert row_weights(mixed).max() == 12
    assert set(column_weights(mixed)[: mixed.nb - mixed.mb].tolist()) == {2, 3}
    assert len(mixed.entries) > 48

    assert codes.load("w3_z64").z == 64


def test_unsent_symbols_sit_in_weight3_columns():
    punctured = shortened = 0
    for name in WEIGHT3:
        this = codes.load(name)
        weight = np.repeat(column_weights(this), this.z)
        punctured += bool(np.any(weight[this.punctured_mask()] == 3))
        shortened += bool(np.any(weight[this.shortened_mask()] == 3))
    assert punctured >= 2 and shortened >= 2


@pytest.mark.parametrize("name", WEIGHT3)
def test_codewords_satisfy_h(name):
    this = codes.load(name)
    rng = np.random.default_rng(12)
    words = galois_ref.random_codewords(this, 8, rng)
    assert np.all(spec_h(this) @ GF(words.T) == 0)
    assert np.all(this.syndrome_weight(words) == 0)
    assert np.all(words[:, this.shortened_mask()] == 0)

    noisy = words.copy()
    flips = rng.integers(0, 4, noisy.shape) == 0
    noisy[flips] ^= rng.integers(1, 64, np.count_nonzero(flips))
    expected = np.asarray(spec_h(this) @ GF(noisy.T)).T
    assert np.array_equal(this.syndrome(noisy), expected)


@pytest.mark.parametrize("name", WEIGHT3)
def test_encoder_matches_galois(name):
    this = codes.load(name)
    rng = np.random.default_rng(13)
    info = rng.integers(0, 64, size=(4, this.info_symbols))
    words = np.stack([encoder.encode(this, row) for row in info])
    assert np.all(spec_h(this) @ GF(words.T) == 0)
    assert np.array_equal(galois_ref.codewords(this, words[:, : this.k]), words)


# entry count
def test_entry_count_defaults_to_2nb():
    plain = codes.load("n192_r12")
    assert plain.count == 0 and plain.entry_count == 12
    assert "count" not in plain.to_dict()

    heavy = codes.load("w3_n192_r12")
    assert heavy.to_dict()["count"] == 15
    assert Code.from_dict(heavy.to_dict()).entries == heavy.entries

    # without a count, extra entries give their number and missing ones are an error
    data = heavy.to_dict()
    del data["count"]
    assert Code.from_dict(data).count == 15
    with pytest.raises(ValueError):
        Code(plain.z, plain.nb, plain.mb, plain.entries[:-1])
    with pytest.raises(ValueError):
        Code(heavy.z, heavy.nb, heavy.mb, heavy.entries, count=14)
    with pytest.raises(ValueError):
        Code(heavy.z, heavy.nb, heavy.mb, heavy.entries, count=128)
    assert Code(plain.z, plain.nb, plain.mb, plain.entries[:-1], count=11).check() == codes.PARITY


def test_count_over_72_is_dimensions():
    small = codes.load("w3_n192_r12")
    big = Code(small.z, small.nb, small.mb, (small.entries * 5)[:72], count=75)
    assert big.entry_count == 75 and len(big.entries) == 72
    assert big.check() == codes.DIMENSIONS


# refusals
def test_new_refusals():
    small = codes.load("w3_n192_r12")
    column0 = [number for number, entry in enumerate(small.entries) if entry[1] == 0]
    assert edited(small, drop=column0).check() == codes.COLUMN_WEIGHT
    assert edited(small, drop=column0[1:]).check() == codes.COLUMN_WEIGHT
    assert edited(small, drop=column0[:1]).check() == codes.ACCEPTED

    wide = codes.load("w3_n384_r13")
    rows = {row for row, col, _, _ in wide.entries if col == 1}
    free = next(row for row in range(wide.mb) if row not in rows)
    assert edited(wide, add=[(free, 1, 3, 5)]).check() == codes.COLUMN_WEIGHT

    # a parity column of weight 1 or 3 is PARITY, not COLUMN_WEIGHT
    parity = wide.nb - wide.mb
    assert edited(wide, add=[(4, parity, 0, 9)]).check() == codes.PARITY
    last = [number for number, entry in enumerate(wide.entries) if entry[1] == wide.nb - 1]
    assert edited(wide, drop=last[:1]).check() == codes.PARITY

    # two entries of a weight-3 column in one row, before its weight is looked at
    row, col, shift, coef = small.entries[column0[2]]
    same = edited(small, drop=[column0[2]], add=[(small.entries[column0[1]][0], col, shift, coef)])
    assert same.check() == codes.SAME_ROW


def test_first_failing_reason_still_wins():
    small = codes.load("w3_n192_r12")
    column0 = [number for number, entry in enumerate(small.entries) if entry[1] == 0]
    # weight 1 and a zero coefficient: COLUMN_WEIGHT comes before ENTRY
    this = edited(small, drop=column0[1:])
    data = this.to_dict()
    data["entries"][-1][3] = 0
    assert Code.from_dict(data).check() == codes.COLUMN_WEIGHT
    # an empty column leaves row weights that are also too low
    heavy = codes.load("bad_column_weight_0")
    assert heavy.check() == codes.COLUMN_WEIGHT


# decoder
@pytest.mark.parametrize("name", WEIGHT3)
def test_noise_free_frames_decode_in_one_iteration(name):
    check_one_iteration(codes.load(name), 4, 22, (0, 3, 12))


def test_three_term_message_by_hand():
    offset = 3
    icost = np.full(64, 10)
    icost[5] = 0
    icost[40] = 250
    # R1 found 5 and 9, its fillers and the rest at 4 + 3; R2 found 9, the rest at 0 + 3
    r1 = (np.array([5, 9] + list(range(20, 34))), np.array([0, 4] + [7] * 14), 2)
    r2 = (np.array([9] + list(range(20, 35))), np.array([0] + [3] * 15), 1)
    sym, cost, found = ems.vn_message(icost, *r1, False, False, offset, second=(*r2, False))
    # c(5) = 0 + 0 + 3, c(9) = 10 + 4 + 0, the rest 10 + 7 + 3, and c(40) = 250 + 7 + 3 saturates
    assert sym.tolist() == [5, 9] + [a for a in range(64) if a not in (5, 9)][:14]
    assert cost.tolist() == [0, 11] + [17] * 14
    assert found == 16

    # a uniform second message gives the weight-2 rule
    alone = ems.vn_message(icost, *r1, False, False, offset)
    with_uniform = ems.vn_message(icost, *r1, False, False, offset, second=(*r2, True))
    assert all(np.array_equal(a, b) for a, b in zip(alone, with_uniform))

    # both others uniform leaves the intrinsic costs
    both = ems.vn_message(icost, *r1, True, False, offset, second=(*r2, True))
    assert both[0].tolist()[:3] == [5, 0, 1] and both[1].tolist()[:3] == [0, 10, 10]

    # saturation before normalizing: c(0) = 10, c(5) = 253, c(9) = 254, the rest 260 -> 255
    flat = np.full(64, 250)
    flat[0] = 0
    sym, cost, _ = ems.vn_message(flat, *r1, False, False, offset, second=(*r2, False))
    assert sym.tolist() == [0, 5, 9] + [a for a in range(1, 64) if a not in (5, 9)][:13]
    assert cost.tolist() == [0, 243, 244] + [245] * 13

    # a shortened VN sends its fixed message whatever the others say
    sym, cost, _ = ems.vn_message(icost, *r1, False, True, offset, second=(*r2, False))
    assert sym.tolist() == list(range(16)) and cost.tolist() == [0] + [255] * 15


def test_four_term_decision_does_not_saturate():
    offset = 0
    icost = np.full(64, 255)
    icost[1] = icost[2] = 200
    new = (np.array([1, 2] + list(range(3, 17))), np.array([50, 40] + [255] * 14), 16)
    other1 = (np.array([1, 2] + list(range(3, 17))), np.array([30, 20] + [255] * 14), 16)
    other2 = (np.array([1, 2] + list(range(3, 17))), np.array([20, 20] + [255] * 14), 16)
    # symbol 1 sums to 300 and symbol 2 to 280, both above 255
    assert ems.decision(icost, *new, False, *other1, False, False, offset, third=(*other2, False)) == 2
    # equal sums go to the lower symbol
    tie = (np.array([1, 2] + list(range(3, 17))), np.array([20, 40] + [255] * 14), 16)
    assert ems.decision(icost, *new, False, *other1, False, False, offset, third=(*tie, False)) == 1
    # the third term left out is the release 1.0 rule
    assert ems.decision(icost, *new, False, *other1, False, False, offset, third=(*other2, True)) == ems.decision(
        icost, *new, False, *other1, False, False, offset
    )
    assert ems.decision(icost, *new, False, *other1, False, True, offset, third=(*other2, False)) == 0


def expected_flags(this, row, first_iteration):
    """Uniform flags of the first and second other message of every entry in a row."""
    first, second = [], []
    for _, col, _, _ in sorted(entry for entry in this.entries if entry[0] == row):
        others = sorted(other for other, c, _, _ in this.entries if c == col and other != row)
        # in the first iteration only the rows above have been processed
        pending = (lambda other: other > row) if first_iteration else (lambda other: False)
        first.append(pending(others[0]))
        second.append(len(others) < 2 or pending(others[1]))
    return first, second


@pytest.mark.parametrize("name", ["w3_n192_r12", "w3_mixed_rw12"])
def test_uniform_flags_of_both_other_messages(name):
    this = codes.load(name)
    _, soft = noisy_frames(this, 1, 0.5, 62)
    _, _, _, trace = decoder.decode(this, soft, 2, 3, trace=True)
    assert len(trace[0]) == 2
    for iteration, first_iteration in zip(trace[0], (True, False)):
        for layer in iteration["layers"]:
            first, second = expected_flags(this, layer["row"], first_iteration)
            assert layer["uniform"].tolist() == first
            assert layer["uniform2"].tolist() == second

    # layer 0 of the first iteration has only the intrinsic costs to go on
    layer = trace[0][0]["layers"][0]
    vn = layer["vn"]
    icost = ems.intrinsic(soft[0])
    blank = (np.zeros(vn.shape + (16,), int), np.zeros(vn.shape + (16,), int), np.full(vn.shape, 16))
    sym, cost, _ = ems.vn_message(icost[vn], *blank, True, this.shortened_mask()[vn], 3)
    assert np.array_equal(layer["v2c"][0], sym) and np.array_equal(layer["v2c"][1], cost)


def test_release_1_0_codes_see_no_second_message():
    this = codes.load("n384_r13")
    _, soft = noisy_frames(this, 1, 2.0, 63)
    _, _, _, trace = decoder.decode(this, soft, 2, 3, trace=True)
    for iteration in trace[0]:
        for layer in iteration["layers"]:
            assert np.all(layer["uniform2"])


@pytest.mark.parametrize(
    "name, ebn0, frames",
    [
        ("w3_n192_r12", 1.8, 2),
        ("w3_z64", 2.0, 1),
        ("w3_mixed_rw12", 2.8, 2),
        ("w3_c1", 3.0, 2),
    ],
)
def test_batch_matches_edge_by_edge_schedule(name, ebn0, frames):
    this = codes.load(name)
    _, soft = noisy_frames(this, frames, ebn0, 32)
    check_against_edges(this, soft, 3, 2)


@pytest.mark.parametrize("name", ["w3_n192_r12", "w3_mixed_rw12"])
def test_syndrome_weight_and_early_stop(name):
    this = codes.load(name)
    ebn0 = {"w3_n192_r12": 2.2, "w3_mixed_rw12": 3.2}[name]
    _, soft = noisy_frames(this, 16, ebn0, 42)
    check_early_stop(this, soft, 8, 2, 5)


# release 1.0 results, recorded from the model before column weight 3 was added
RELEASE_1_0_DIGESTS = {
    "n192_r12": (1.6, "b0f8429c7af406d88fa0467bdc31ec535257bf05d6d7c9f9ac0e2ce2f3a2010e"),
    "n384_r13": (1.6, "461878539bc6e121f8e0a354e9934a61a81fa0715c6322b6967e2e7262197231"),
    "n384_r56": (3.4, "3ccc88402ef16f6e0a89e611ad5b4f8e660b995d4a3ef543750a4bde512d9aef"),
    "n288_r23": (2.2, "4d2f0ca3941b329b75f57cfb2ab3e5c3564b68918af2421909bf6b7630e433be"),
}


@pytest.mark.parametrize("name", RELEASE_1_0)
def test_release_1_0_results_unchanged(name):
    # decisions, iterations and syndrome weights at two offsets, a three-iteration trace and four codewords
    this = codes.load(name)
    ebn0, expected = RELEASE_1_0_DIGESTS[name]
    rng = np.random.default_rng(2024)
    words = galois_ref.random_codewords(this, 12, rng)
    llr = channel.transmit(words, ebn0, channel.rate(this), rng)
    soft = channel.plain_soft(this, channel.quantize(llr))
    digest = hashlib.sha256()
    for offset in (3, 12):
        for part in decoder.decode(this, soft, 8, offset):
            digest.update(part.astype(np.int64).tobytes())
    _, _, _, trace = decoder.decode(this, soft[:1], 3, 3, trace=True)
    for iteration in trace[0]:
        for layer in iteration["layers"]:
            for part in layer["c2v"] + layer["v2c"]:
                digest.update(np.asarray(part, dtype=np.int64).tobytes())
    for row in rng.integers(0, 64, (4, this.info_symbols)):
        digest.update(encoder.encode(this, row).astype(np.int64).tobytes())
    assert digest.hexdigest() == expected


# float reference
@pytest.mark.parametrize("name", ["w3_n192_r12", "w3_mixed_rw12"])
def test_float_reference_noise_free(name):
    check_float_noise_free(codes.load(name), 3, 84)


def test_float_reference_converges_on_weight3():
    check_float_convergence(codes.load("w3_n192_r12"), 40, 2.2, 85, 2)


# registers
def test_id_and_entry_addresses():
    regs = job.Registers()
    assert regs.read(job.ID) == 0x4B4C0104 == hist.ID_VALUE
    assert [job.entry_address(e) for e in (0, 47, 48, 71)] == [0x100, 0x1BC, 0x300, 0x35C]
    assert job.entry_index(0x1C0) is None and job.entry_index(0x360) is None
    assert job.entry_index(0x2FC) is None and job.entry_index(0x300) == 48


def test_code_count_register():
    regs = job.Registers()
    assert regs.read(job.CODE_COUNT) == 0
    regs.write(job.CODE_SEL, 4)
    regs.write(job.CODE_COUNT, 0xFFFF_FFC5)
    assert regs.read(job.CODE_COUNT) == 0x45
    regs.write(job.CODE_SEL, 5)
    assert regs.read(job.CODE_COUNT) == 0

    # entries above 47 are their own words, and the old space past entry 47 is not an entry
    regs.write(job.entry_address(48), 0xFFFF_FFFF)
    regs.write(job.entry_address(71), 0x0102_0301)
    regs.write(0x1C0, 0x1234)
    assert regs.read(job.entry_address(48)) == job.Registers.ENTRY_MASK
    assert regs.read(job.entry_address(71)) == 0x0102_0301
    assert regs.read(0x1C0) == 0
    regs.write(job.CODE_SEL, 4)
    assert regs.read(job.entry_address(48)) == 0


@pytest.mark.parametrize("name", WEIGHT3)
def test_weight3_codes_commit_through_registers(name):
    regs = job.Registers()
    code = codes.load(name)
    assert program(regs, 3, code) == 1
    assert regs.table.codes[3].entries == code.entries
    # the count and the entries are locked while the code is valid
    regs.write(job.CODE_COUNT, 5)
    regs.write(job.entry_address(len(code.entries) - 1), 0)
    assert regs.read(job.CODE_COUNT) == len(code.entries)
    assert regs.read(job.entry_address(len(code.entries) - 1)) == job.code_register_values(code)[4][-1]


def test_weight3_code_with_count_left_at_zero():
    # the commit reads 2 nb = 12 entries, so row 2 keeps none of its info entries
    regs = job.Registers()
    assert program(regs, 0, codes.load("w3_n192_r12"), count=0) == codes.ROW_WEIGHT << 4
    regs = job.Registers()
    assert program(regs, 0, codes.load("w3_n192_r12"), count=73) == codes.DIMENSIONS << 4


@pytest.mark.parametrize("name", ["w3_n192_r12", "w3_mixed_rw12"])
def test_weight3_jobs_through_the_job_model(name):
    code = codes.load(name)
    model = job.JobModel(job.Memory(), def_iter=5)
    model.load_code(2, code)
    word = galois_ref.random_codewords(code, 1, np.random.default_rng(5))[0]

    model.memory.write(0x1000, noise_free_llrs(code, 0, code.buf_len, word))
    result = model.run(job.Submission(0, 0, job.Descriptor(tag=9, code=2, e_bits=code.buf_len, in_addr=0x1000,
                                                           out_addr=0x9000)))
    assert result.record.status == job.OK and result.record.iterations == 1 and result.record.weight == 0
    assert np.array_equal(result.decisions, word)

    model.memory.write(0x2000, ratematch.pack_symbols(word[code.info_index()]))
    result = model.run(job.Submission(0, 1, job.Descriptor(tag=10, op=job.ENCODE, code=2, e_bits=code.buf_len,
                                                           in_addr=0x2000, out_addr=0xA000)))
    assert result.record.status == job.OK
    assert np.array_equal(result.codeword, word)
