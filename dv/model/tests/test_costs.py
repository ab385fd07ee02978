# Symbol-cost decoding and the receive path of symbol-cost jobs
from dataclasses import replace

import numpy as np
import pytest

from klmodel import channel, code as codes, decoder, ems, galois_ref, hist, job, qam, ratematch
from test_decoder import decode_by_edges
from test_job import program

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
    soft = noisy_soft(this, 6, ebn0, seed=len(name))
    offset = this.job_offset(3)
    expected = decoder.decode(this, soft, 6, offset)
    seen = decoder.decode_costs(this, ems.intrinsic(soft), 6, offset)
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
    single = decoder.decode_costs(this, costs[0], 2, 3)
    batch = decoder.decode_costs(this, costs, 2, 3)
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


def test_rx_costs_of_the_worked_example():
    # n384_r13 RV 3 with E = 400 wraps, skips the shortened symbols and repeats 48 symbols
    this = codes.load("n384_r13")
    received = np.zeros((400, 64), dtype=np.int64)
    received[:, 0] = np.arange(400) % 100 + 1
    seen = ratematch.rx_costs(this, 3, ratematch.pack_costs(received))[:, 0]
    expected = np.zeros(this.n, dtype=np.int64)
    expected[296:384] += received[0:88, 0]
    expected[16:112] += received[88:184, 0]
    expected[128:344] += received[184:400, 0]
    np.testing.assert_array_equal(seen, expected)

    # codeword symbols 296 to 343 are received twice
    assert seen[296] == received[0, 0] + received[352, 0]
    assert not seen[:16].any() and not seen[112:128].any()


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


# symbol-cost jobs
CODE_INDEX = 2
UNALIGNED_INDEX = 7


@pytest.fixture
def model():
    result = job.JobModel(job.Memory())
    result.load_code(CODE_INDEX, codes.load("n192_r12"))
    result.load_code(UNALIGNED_INDEX, codes.load("n288_r23"))
    return result


def cost_job(**fields):
    values = dict(tag=40, op=job.COSTS, code=CODE_INDEX, e_bits=192, in_addr=0x10003, out_addr=0x90000)
    values.update(fields)
    return job.Descriptor(**values)


def encoded_labels(model, index, rv, e_sym, seed):
    """Information symbols and the labels an encode job of E = 6 e_sym sends."""
    this = model.table.codes[index]
    info = np.random.default_rng(seed).integers(0, 64, this.info_symbols)
    model.memory.write(0x1000, ratematch.pack_symbols(info))
    encode = job.Descriptor(tag=1, op=job.ENCODE, code=index, rv=rv, e_bits=6 * e_sym, in_addr=0x1000, out_addr=0x2000)
    result = model.run(job.Submission(0, 0, encode))
    assert result.record.status == job.OK
    return info, qam.labels_from_bits(ratematch.unpack_bits(result.output[1], 6 * e_sym))


@pytest.mark.parametrize(
    "fields, status",
    [
        (dict(), None),
        (dict(e_bits=1536), None),
        (dict(rv=3), None),
        (dict(combine=1), job.BAD_DESC),
        (dict(e_bits=0), job.BAD_DESC),
        (dict(e_bits=1537), job.BAD_DESC),
        (dict(e_bits=9217), job.BAD_DESC),
        (dict(iter_limit=31), job.BAD_DESC),
        (dict(op=3), job.BAD_DESC),
        (dict(code=UNALIGNED_INDEX), None),
        (dict(code=UNALIGNED_INDEX, rv=1), job.BAD_DESC),
        (dict(code=UNALIGNED_INDEX, rv=3), job.BAD_DESC),
        (dict(code=5), job.BAD_CODE),
        (dict(code=5, rv=1), job.BAD_CODE),
        (dict(code=5, combine=1), job.BAD_DESC),
        (dict(code=5, e_bits=1537), job.BAD_DESC),
    ],
)
def test_cost_descriptor_checks(model, fields, status):
    desc = cost_job(**fields)
    assert model.check_descriptor(desc) == status
    if status is not None:
        result = model.run(job.Submission(1, 6, desc))
        assert result.record == job.Completion(tag=40, ring=1, status=status, index=6)
        assert result.output is None and result.costs is None


def test_bit_job_on_an_unaligned_rv_still_runs(model):
    assert model.check_descriptor(job.Descriptor(code=UNALIGNED_INDEX, rv=1, e_bits=100)) is None


def test_code_align_reads_aligned_rvs():
    regs = job.Registers()
    assert program(regs, 4, codes.load("n288_r23")) == 1
    assert regs.read(job.CODE_ALIGN) == 0x1
    assert program(regs, 5, codes.load("n384_r13")) == 1
    assert regs.read(job.CODE_ALIGN) == 0xF
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert regs.read(job.CODE_ALIGN) == 0
    regs.write(job.CODE_SEL, 4)
    assert regs.read(job.CODE_STATUS) == 1 and regs.read(job.CODE_ALIGN) == 0x1


@pytest.mark.parametrize("rv, e_sym", [(0, 192), (3, 250), (1, 500)])
def test_noiseless_cost_job_returns_the_information(model, rv, e_sym):
    info, labels = encoded_labels(model, CODE_INDEX, rv, e_sym, seed=rv)
    model.memory.write(0x10003, ratematch.pack_costs(qam.noiseless_costs(labels)))
    result = model.run(job.Submission(3, 8, cost_job(rv=rv, e_bits=e_sym)))
    assert result.record == job.Completion(tag=40, ring=3, status=job.OK, index=8, combined=0, iterations=1)
    assert result.output == (0x90000, ratematch.pack_symbols(info))


def test_noisy_cost_job_is_decode_costs_of_its_bytes(model):
    this = model.table.codes[CODE_INDEX]
    rng = np.random.default_rng(8)
    _, labels = encoded_labels(model, CODE_INDEX, 1, 230, seed=8)
    es_n0 = qam.es_n0_from_ebn0(2.2, channel.rate(this, 6 * 230))
    data = ratematch.pack_costs(qam.symbol_costs(qam.awgn(qam.modulate(labels), es_n0, rng), es_n0))
    model.memory.write(0x10003, data)
    model.def_iter = 12
    result = model.run(job.Submission(0, 0, cost_job(rv=1, e_bits=230)))

    costs = ratematch.rx_costs(this, 1, data)
    decisions, iterations, weight = decoder.decode_costs(this, costs, 12, 3)
    np.testing.assert_array_equal(result.costs, costs)
    np.testing.assert_array_equal(result.decisions, decisions[0])
    assert (result.record.iterations, result.record.weight) == (iterations[0], weight[0])
    assert result.record.status == (job.OK if weight[0] == 0 else job.DECODE_FAIL)
    assert result.record.combined == 0


@pytest.mark.parametrize("e_sym", [1023, 1024, 1536])
def test_long_cost_jobs_read_64_e_bytes(model, e_sym):
    rng = np.random.default_rng(e_sym)
    model.memory.write(0x10003, rng.integers(0, 256, 64 * e_sym).astype(np.uint8).tobytes())
    model.memory.write(0x10003 + 64 * e_sym, bytes([255]) * 64)
    result = model.run(job.Submission(0, 0, cost_job(e_bits=e_sym, iter_limit=1)))
    assert result.record.status in (job.OK, job.DECODE_FAIL)
    expected = ratematch.rx_costs(model.table.codes[CODE_INDEX], 0, model.memory.read(0x10003, 64 * e_sym))
    np.testing.assert_array_equal(result.costs, expected)

    # an error on the last byte fails the job, one just past it does not
    model.read_errors.append((0x10003 + 64 * e_sym, 0x10003 + 64 * e_sym + 1))
    assert model.run(job.Submission(0, 1, cost_job(e_bits=e_sym, iter_limit=1))).record.status != job.READ_ERR
    model.read_errors.append((0x10002 + 64 * e_sym, 0x10003 + 64 * e_sym))
    result = model.run(job.Submission(0, 2, cost_job(e_bits=e_sym, iter_limit=1)))
    assert result.record == job.Completion(tag=40, ring=0, status=job.READ_ERR, index=2)


def bit_job(tag, slot, combine, address):
    this = codes.load("n192_r12")
    return job.Descriptor(tag=tag, code=CODE_INDEX, slot=slot, combine=combine, e_bits=this.buf_len,
                          in_addr=address, out_addr=0xA0000)


@pytest.mark.parametrize("cost_outcome", [None, job.ABORT_QUEUED, job.ABORT_FETCH, job.ABORT_DECODING, "read_error"])
def test_cost_job_leaves_the_slot_alone(model, cost_outcome):
    rng = np.random.default_rng(11)
    this = model.table.codes[CODE_INDEX]
    model.memory.write(0x40000, (rng.integers(-20, 20, this.buf_len) & 0x3F).astype(np.uint8).tobytes())
    model.memory.write(0x50000, (rng.integers(-20, 20, this.buf_len) & 0x3F).astype(np.uint8).tobytes())
    model.memory.write(0x10003, rng.integers(0, 256, 64 * 192).astype(np.uint8).tobytes())
    if cost_outcome == "read_error":
        model.read_errors.append((0x10100, 0x10101))

    first = model.run(job.Submission(0, 0, bit_job(1, 9, 0, 0x40000)))
    alone = model.fork()
    abort = cost_outcome if cost_outcome != "read_error" else None
    costly = model.run(job.Submission(1, 0, cost_job(slot=9), abort=abort))
    assert costly.record.combined == 0
    assert np.array_equal(model.harq.values, alone.harq.values)
    assert np.array_equal(model.harq.valid, alone.harq.valid)

    # the COMBINE behind it adds onto the NEW as if the cost job were not there
    with_cost = model.run(job.Submission(0, 1, bit_job(2, 9, 1, 0x50000)))
    without = alone.run(job.Submission(0, 1, bit_job(2, 9, 1, 0x50000)))
    assert first.record.combined == with_cost.record.combined == 1
    assert with_cost.record == without.record
    np.testing.assert_array_equal(with_cost.slot_values, without.slot_values)


def test_cost_job_on_an_invalid_slot_leaves_it_invalid(model):
    model.memory.write(0x10003, bytes(64 * 10))
    model.run(job.Submission(0, 0, cost_job(slot=4, e_bits=10)))
    assert not model.harq.valid.any()


@pytest.mark.parametrize(
    "abort, status",
    [(job.ABORT_QUEUED, job.ABORTED), (job.ABORT_FETCH, job.ABORTED), (job.ABORT_DECODING, job.ABORTED),
     (job.ABORT_LATE, job.OK)],
)
def test_cost_job_aborts(model, abort, status):
    _, labels = encoded_labels(model, CODE_INDEX, 0, 192, seed=3)
    model.memory.write(0x10003, ratematch.pack_costs(qam.noiseless_costs(labels)))
    result = model.run(job.Submission(2, 5, cost_job(), abort=abort))
    assert result.record.status == status and result.record.combined == 0
    assert (result.output is None) == (status == job.ABORTED)


def test_cost_decodes_count_as_first_transmissions(model):
    record = job.Completion(tag=1, ring=0, status=job.OK, index=0, iterations=4)
    failed = job.Completion(tag=1, ring=0, status=job.DECODE_FAIL, index=0, iterations=9, weight=3)
    desc = cost_job()
    assert hist.event_of(desc, record, hist.COMBINED) == hist.Event(CODE_INDEX, 4, hist.FIRST)
    assert hist.event_of(desc, failed, None) == hist.Event(CODE_INDEX, hist.FAIL_BIN, hist.FIRST)
    for status in (job.BAD_DESC, job.BAD_CODE, job.READ_ERR, job.ABORTED):
        assert hist.event_of(desc, job.Completion(tag=1, ring=0, status=status, index=0), hist.FIRST) is None

    # a valid slot of the same number does not make it a combined decode
    model.harq.store(desc.slot, [1, 2, 3], combine=False)
    assert hist.load_kind(model.harq, replace(desc, combine=1)) == hist.FIRST


@pytest.mark.parametrize("name, ebn0", [("n192_r12", 5.5), ("w3_n192_r12", 5.5), ("t_n192_r12", 5.5)])
def test_qam_costs_against_the_edge_schedule(name, ebn0):
    # 64-QAM costs are not sums of six bit costs, so they reach inputs that no LLR gives
    this = codes.load(name)
    rng = np.random.default_rng(12)
    words = galois_ref.random_codewords(this, 2, rng)
    es_n0 = qam.es_n0_from_ebn0(ebn0, channel.rate(this))
    costs = qam.symbol_costs(qam.awgn(qam.modulate(words), es_n0, rng), es_n0)
    decisions, iterations, weight = decoder.decode_costs(this, costs, 4, 2)
    for frame in range(len(words)):
        expected = decode_by_edges(this, None, 4, 2, icost=costs[frame].astype(np.int64))
        np.testing.assert_array_equal(decisions[frame], expected[0])
        assert (iterations[frame], weight[frame]) == expected[1:]
    assert iterations.max() > 1
