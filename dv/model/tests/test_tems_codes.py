# T-EMS codes, the CHECK_NODE rule, CODE_CNP, per-code offsets and T-EMS decodes
import numpy as np
import pytest

from klmodel import decoder, ems, encoder, galois_ref, job, ratematch, tems
from klmodel import code as codes
from klmodel.code import Code
from test_code import spec_h
from test_decoder import check_against_edges, check_early_stop, check_one_iteration, noisy_frames
from test_job import noise_free_llrs, program

GF = galois_ref.GF
TEMS_CODES = ["t_n384_r56_w3", "t_n384_rw22", "t_n192_r12", "t_n384_r56_ps", "t_n192_rw3", "t_n384_z64"]
OFFSET_EN = 1 << 8


def row_weights(this):
    return np.bincount([row for row, _, _, _ in this.entries], minlength=this.mb).tolist()


def column_weights(this):
    return np.bincount([col for _, col, _, _ in this.entries], minlength=this.nb)


def with_cnp(this, kind=codes.EMS, offset=None):
    data = this.to_dict()
    data.pop("kind", None)
    data.pop("offset", None)
    return Code.from_dict(dict(data, kind=kind, **({} if offset is None else {"offset": offset})))


# test codes
def test_every_t_code_is_tems_and_accepted():
    names = [name for name in codes.names() if name.startswith("t_")]
    assert sorted(names) == sorted(TEMS_CODES)
    for name in names:
        this = codes.load(name)
        assert this.kind == codes.TEMS and this.check() == codes.ACCEPTED, name


def test_heavy_code_of_the_budget():
    this = codes.load("t_n384_r56_w3")
    assert (this.z, this.nb, this.mb, this.punct, this.shorten) == (16, 24, 4, 0, 0)
    assert np.all(column_weights(this)[:20] == 3)
    assert row_weights(this) == [17] * 4
    assert len(this.entries) == 68 == this.count
    assert len(this.entries) * this.z == 1088
    assert this.info_symbols * 6 == 1920


def test_widest_legal_rows():
    this = codes.load("t_n384_rw22")
    assert (this.z, this.nb, this.mb) == (16, 24, 4)
    assert row_weights(this) == [22, 22, 12, 12]


def test_tems_copy_of_n192_r12():
    this = codes.load("t_n192_r12")
    plain = codes.load("n192_r12")
    assert this.entries == plain.entries
    assert (this.z, this.nb, this.mb, this.k0) == (plain.z, plain.nb, plain.mb, plain.k0)
    assert plain.kind == codes.EMS and this.kind == codes.TEMS


def test_special_t_codes():
    names = [codes.load(name) for name in TEMS_CODES]
    assert any(this.punct and this.shorten for this in names)
    assert any(min(row_weights(this)) == 3 for this in names)
    assert any(this.z == 64 for this in names)
    offsets = {this.offset for this in names if this.offset is not None}
    assert len(offsets) >= 2


@pytest.mark.parametrize("name", TEMS_CODES)
def test_codewords_satisfy_h(name):
    this = codes.load(name)
    assert np.array_equal(this.H(), np.asarray(spec_h(this)))
    assert np.linalg.matrix_rank(spec_h(this)[:, this.k :]) == this.mb * this.z
    words = galois_ref.random_codewords(this, 6, np.random.default_rng(3))
    assert np.all(spec_h(this) @ GF(words.T) == 0)
    info = words[:, : this.k][:, this.info_index()]
    for frame in range(len(words)):
        assert np.array_equal(encoder.encode(this, info[frame]), words[frame])


# commit rules
def test_check_node_rule():
    heavy = codes.load("t_n384_r56_w3")
    assert with_cnp(heavy).check() == codes.CHECK_NODE
    assert with_cnp(heavy, offset=2).check() == codes.CHECK_NODE
    assert codes.load("bad_check_node_r56_w3").check() == codes.CHECK_NODE

    thirteen = codes.load("bad_row_weight_13")
    assert row_weights(thirteen) == [13, 16, 7]
    assert thirteen.check() == codes.CHECK_NODE
    assert with_cnp(thirteen, codes.TEMS).check() == codes.ACCEPTED

    # twelve is the last weight EMS takes
    assert max(row_weights(codes.load("w3_mixed_rw12"))) == 12
    assert codes.load("w3_mixed_rw12").check() == codes.ACCEPTED


def test_row_weight_2_is_refused_for_either_kind():
    two = codes.load("bad_row_weight_2")
    assert two.check() == codes.ROW_WEIGHT
    assert with_cnp(two, codes.TEMS).check() == codes.ROW_WEIGHT
    assert codes.load("bad_row_weight_2_tems").kind == codes.TEMS


def test_lower_reasons_come_before_check_node():
    assert codes.load("bad_rate_match_rw13").check() == codes.RATE_MATCH
    data = codes.load("bad_check_node_r56_w3").to_dict()
    data["entries"][0][3] = 0
    assert Code.from_dict(data).check() == codes.ENTRY


def test_cnp_word_and_file_keys():
    assert codes.load("n192_r12").cnp == 0
    assert codes.load("t_n192_r12").cnp == 1
    assert codes.load("t_n384_r56_w3").cnp == 1 | OFFSET_EN | 2 << 16
    assert codes.load("bad_check_node_rw22_offset").cnp == OFFSET_EN | 4 << 16
    data = codes.load("t_n384_z64").to_dict()
    assert data["kind"] == "tems" and data["offset"] == 5
    assert "kind" not in codes.load("n192_r12").to_dict()
    assert Code.from_dict(data).cnp == codes.load("t_n384_z64").cnp
    with pytest.raises(ValueError):
        with_cnp(codes.load("n192_r12"), "trellis")
    with pytest.raises(ValueError):
        with_cnp(codes.load("n192_r12"), offset=256)


# registers
def test_id_is_minor_4():
    assert job.Registers().read(job.ID) == 0x4B4C0104


def test_code_cnp_register_fields_and_selection():
    regs = job.Registers()
    assert regs.read(job.CODE_CNP) == 0
    regs.write(job.CODE_SEL, 6)
    regs.write(job.CODE_CNP, 0xFFFF_FFFF)
    assert regs.read(job.CODE_CNP) == 0x00FF_0101
    regs.write(job.CODE_CNP, 0x1234_5678, strobe=0x4)
    assert regs.read(job.CODE_CNP) == 0x0034_0101
    regs.write(job.CODE_SEL, 7)
    assert regs.read(job.CODE_CNP) == 0


@pytest.mark.parametrize(
    "name, cnp, reason",
    [
        ("t_n384_r56_w3", 0, codes.CHECK_NODE),
        ("t_n384_r56_w3", OFFSET_EN | 3 << 16, codes.CHECK_NODE),
        ("t_n384_r56_w3", 1, codes.ACCEPTED),
        ("t_n384_rw22", 1 | OFFSET_EN, codes.ACCEPTED),
        ("n192_r12", 1, codes.ACCEPTED),
        ("bad_row_weight_2", 1, codes.ROW_WEIGHT),
    ],
)
def test_commit_reads_kind(name, cnp, reason):
    regs = job.Registers()
    assert program(regs, 2, codes.load(name), cnp=cnp) >> 4 == reason
    if reason == codes.ACCEPTED:
        committed = regs.table.codes[2]
        assert committed.kind == codes.KINDS[cnp & 1]
        assert committed.offset == (cnp >> 16 if cnp & OFFSET_EN else None)


def test_code_cnp_kept_through_invalidate_and_locked():
    regs = job.Registers()
    this = codes.load("t_n384_r56_w3")
    assert program(regs, 9, this) == 1
    assert regs.read(job.CODE_CNP) == this.cnp
    regs.write(job.CODE_CNP, 0)
    assert regs.read(job.CODE_CNP) == this.cnp
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert regs.read(job.CODE_CNP) == this.cnp
    regs.write(job.CODE_CNP, 0)
    assert regs.read(job.CODE_CNP) == 0
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == codes.CHECK_NODE << 4


# jobs
def recorded_offsets(monkeypatch):
    seen = []
    real = decoder.decode

    def spy(code, llr, iter_limit, offset, trace=False):
        seen.append((code.kind, offset))
        return real(code, llr, iter_limit, offset, trace)

    monkeypatch.setattr(job.decoder, "decode", spy)
    return seen


def decode_job(model, index, code, word, tag):
    address = 0x1000 * (tag + 1)
    model.memory.write(address, noise_free_llrs(code, 0, code.buf_len, word))
    desc = job.Descriptor(tag=tag, code=index, e_bits=code.buf_len, in_addr=address, out_addr=0x80000 + address)
    return model.run(job.Submission(0, tag, desc))


def test_decode_takes_the_code_offset_at_descriptor_read(monkeypatch):
    seen = recorded_offsets(monkeypatch)
    model = job.JobModel(job.Memory(), def_iter=4, cnp_offset=7)
    own = codes.load("t_n384_z64")
    shared = codes.load("t_n192_r12")
    ems_own = with_cnp(codes.load("n192_r12"), offset=1)
    for index, this in enumerate((own, shared, ems_own)):
        model.load_code(index, this)
        word = galois_ref.random_codewords(this, 1, np.random.default_rng(index))[0]
        result = decode_job(model, index, this, word, index)
        assert result.record.status == job.OK and np.array_equal(result.decisions, word)
    assert seen == [(codes.TEMS, 5), (codes.TEMS, 7), (codes.EMS, 1)]


def test_encode_ignores_the_kind():
    this = codes.load("t_n384_r56_ps")
    plain = with_cnp(this)
    info = np.random.default_rng(8).integers(0, 64, this.info_symbols)
    model = job.JobModel(job.Memory())
    model.load_code(0, this)
    model.memory.write(0x2000, ratematch.pack_symbols(info))
    desc = job.Descriptor(tag=1, op=job.ENCODE, code=0, rv=1, e_bits=900, in_addr=0x2000, out_addr=0x3000)
    result = model.run(job.Submission(0, 0, desc))
    assert result.record.status == job.OK
    codeword = encoder.encode(plain, info)
    assert np.array_equal(result.codeword, codeword)
    assert result.output[1] == ratematch.tx(plain, 1, 900, codeword)


# decoder
def test_decoder_calls_the_check_node_of_the_kind(monkeypatch):
    calls = []
    for module, name in ((tems, "tems"), (ems, "ems")):
        real = module.check_node
        monkeypatch.setattr(module, "check_node", lambda *args, real=real, name=name: calls.append(name) or real(*args))
    for name in ("t_n192_r12", "n192_r12"):
        calls.clear()
        this = codes.load(name)
        _, soft = noisy_frames(this, 2, 1.0, 5)
        decoder.decode(this, soft, 2, 3)
        assert set(calls) == {"tems" if this.kind == codes.TEMS else "ems"}


@pytest.mark.parametrize("name", TEMS_CODES)
def test_noise_free_frames_decode_in_one_iteration(name):
    check_one_iteration(codes.load(name), 3, 23, (0, 3, 12))


@pytest.mark.parametrize(
    "name, ebn0, frames",
    [
        ("t_n192_r12", 2.0, 2),
        ("t_n192_rw3", 2.0, 1),
        pytest.param("t_n384_r56_ps", 3.8, 1, marks=pytest.mark.slow),
        pytest.param("t_n384_rw22", 4.0, 1, marks=pytest.mark.slow),
    ],
)
def test_batch_matches_edge_by_edge_schedule(name, ebn0, frames):
    this = codes.load(name)
    _, soft = noisy_frames(this, frames, ebn0, 32)
    check_against_edges(this, soft, 3, 2)


@pytest.mark.parametrize("name, ebn0", [("t_n192_r12", 2.0), ("t_n384_r56_w3", 3.6), ("t_n384_r56_ps", 3.6)])
def test_syndrome_weight_and_early_stop(name, ebn0):
    this = codes.load(name)
    _, soft = noisy_frames(this, 16, ebn0, 42)
    check_early_stop(this, soft, 6, 2, 8)


def test_layer_outputs_are_the_check_node_of_the_permuted_messages():
    # one layer of the trace, recomputed from its own V2C messages
    this = codes.load("t_n384_r56_ps")
    _, soft = noisy_frames(this, 1, 3.0, 43)
    _, _, _, log = decoder.decode(this, soft, 2, 3, trace=True)
    layer = log[0][-1]["layers"][2]
    coef = this.layers()[2]["coef"]
    v_sym, v_cost, _ = layer["v2c"]
    permuted = (GF(v_sym) * GF(coef)[:, None]).view(np.ndarray)
    sym, cost, _ = tems.check_node(permuted, v_cost)
    c_sym, c_cost, c_found = layer["c2v"]
    assert np.array_equal((GF(sym) / GF(coef)[:, None]).view(np.ndarray), c_sym)
    assert np.array_equal(cost, c_cost) and np.all(c_found == 16)
