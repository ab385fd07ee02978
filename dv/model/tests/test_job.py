"""Job-level model: descriptor and record formats, status checks, registers and end-to-end jobs."""

import galois
import numpy as np
import pytest

from klmodel import code as codes
from klmodel import job, ratematch
from klmodel.encoder import encode
from klmodel.job import Completion, Descriptor, JobModel, Memory, Registers, Submission

GF64 = galois.GF(2**6, irreducible_poly="x^6+x+1")


def test_descriptor_layout():
    desc = Descriptor(tag=0xBEEF, op=1, code=9, rv=2, slot=17, combine=1, iter_limit=23, e_bits=9216,
                      in_addr=0x1234_5678_9ABC_DEF0, out_addr=0x0FED_CBA9_8765_4321)
    data = desc.pack()
    assert len(data) == 32
    word0 = int.from_bytes(data[:4], "little")
    assert word0 == 0xBEEF | 1 << 16 | 9 << 18 | 2 << 22 | 17 << 24 | 1 << 29
    assert int.from_bytes(data[4:8], "little") == 23 | 9216 << 16
    assert data[8:16] == bytes.fromhex("f0debc9a78563412")
    assert Descriptor.unpack(data) == desc


def test_completion_layout():
    record = Completion(tag=0x1234, ring=3, status=job.DECODE_FAIL, index=0x7FFF, combined=1,
                        iterations=30, weight=129, phase=1)
    data = record.pack()
    assert data == bytes.fromhex("34120701" "ff7f1e00" "81000000" "00000080")
    assert Completion.unpack(data) == record
    assert job.record_reserved_bits(data) == [0, 0, 0, 0]


def test_phase_toggles_per_lap():
    assert [job.phase_of(position, 2) for position in range(10)] == [1, 1, 1, 1, 0, 0, 0, 0, 1, 1]


@pytest.fixture
def model():
    result = JobModel(Memory())
    result.load_code(0, codes.load("n192_r12"))
    result.load_code(5, codes.load("n384_r13"))
    return result


@pytest.mark.parametrize(
    "fields, status",
    [
        (dict(op=3), job.BAD_DESC),
        (dict(iter_limit=31), job.BAD_DESC),
        (dict(e_bits=0), job.BAD_DESC),
        (dict(e_bits=9217), job.BAD_DESC),
        (dict(code=1), job.BAD_CODE),
        (dict(code=1, e_bits=0), job.BAD_DESC),
    ],
)
def test_descriptor_checks(model, fields, status):
    desc = Descriptor(**{"tag": 77, "e_bits": 100, **fields})
    result = model.run(Submission(ring=2, index=9, descriptor=desc))
    assert result.record == Completion(tag=77, ring=2, status=status, index=9)
    assert result.output is None


def test_descriptor_error_and_flush_records(model):
    desc = Descriptor(tag=5, e_bits=100)
    error = model.run(Submission(1, 3, desc, desc_error=True)).record
    flushed = model.run(Submission(1, 4, desc, flushed=True)).record
    assert error == Completion(tag=0, ring=1, status=job.DESC_ERR, index=3)
    assert flushed == Completion(tag=5, ring=1, status=job.FLUSHED, index=4)


def noise_free_llrs(code, rv, e_bits, word, magnitude=20):
    sent = ratematch.unpack_bits(ratematch.tx(code, rv, e_bits, word), e_bits)
    return bytes(((-magnitude if bit else magnitude) & 0x3F) for bit in sent)


@pytest.mark.parametrize("name", ["n192_r12", "n384_r13", "n384_r56"])
def test_encode_then_decode_in_one_iteration(name):
    code = codes.load(name)
    memory = Memory()
    model = JobModel(memory)
    model.load_code(3, code)
    rng = np.random.default_rng(2)
    info = rng.integers(0, 64, size=code.info_symbols)
    memory.write(0x1000, ratematch.pack_symbols(info))

    e_bits = code.buf_len
    enc = model.run(Submission(0, 0, Descriptor(tag=1, op=job.ENCODE, code=3, rv=0, e_bits=e_bits,
                                                 in_addr=0x1000, out_addr=0x8000)))
    assert enc.record.status == job.OK and enc.record.combined == 0
    assert not np.any(GF64(code.H()) @ GF64(enc.codeword))
    address, sent = enc.output
    assert address == 0x8000 and len(sent) == (e_bits + 7) // 8

    bits = ratematch.unpack_bits(sent, e_bits)
    memory.write(0x20000, bytes(((-20 if bit else 20) & 0x3F) for bit in bits))
    dec = model.run(Submission(1, 0, Descriptor(tag=2, code=3, slot=4, e_bits=e_bits,
                                                 in_addr=0x20000, out_addr=0x30000)))
    assert dec.record == Completion(tag=2, ring=1, status=job.OK, index=0, combined=1, iterations=1)
    assert dec.output == (0x30000, ratematch.pack_symbols(info))


def test_read_error_clears_new_slot_and_keeps_combine_slot(model):
    code = model.table.codes[0]
    word = encode(code, np.zeros(code.info_symbols, dtype=np.int64))
    model.memory.write(0x1000, noise_free_llrs(code, 0, code.buf_len, word))
    model.memory.write(0x4000, noise_free_llrs(code, 0, code.buf_len, word))
    model.read_errors.append((0x4100, 0x4110))

    good = Descriptor(tag=1, slot=6, e_bits=code.buf_len, in_addr=0x1000, out_addr=0x9000)
    assert model.run(Submission(0, 0, good)).record.status == job.OK
    before = model.harq.values[6].copy()

    bad_combine = Descriptor(tag=2, slot=6, combine=1, e_bits=code.buf_len, in_addr=0x4000, out_addr=0x9000)
    result = model.run(Submission(0, 1, bad_combine))
    assert result.record == Completion(tag=2, ring=0, status=job.READ_ERR, index=1)
    assert model.harq.valid[6] and np.array_equal(model.harq.values[6], before)

    bad_new = Descriptor(tag=3, slot=6, e_bits=code.buf_len, in_addr=0x4000, out_addr=0x9000)
    assert model.run(Submission(0, 2, bad_new)).record.status == job.READ_ERR
    assert not model.harq.valid[6]

    # the COMBINE behind the failed NEW acts as NEW
    follow = Descriptor(tag=4, slot=6, combine=1, e_bits=code.buf_len, in_addr=0x1000, out_addr=0x9000)
    result = model.run(Submission(0, 3, follow))
    assert result.record.combined == 1
    assert np.array_equal(model.harq.values[6], before)


def test_abort_outcomes(model):
    code = model.table.codes[0]
    word = encode(code, np.zeros(code.info_symbols, dtype=np.int64))
    model.memory.write(0x1000, noise_free_llrs(code, 0, code.buf_len, word))
    desc = Descriptor(tag=9, slot=2, e_bits=code.buf_len, in_addr=0x1000, out_addr=0x9000)

    assert model.run(Submission(0, 0, desc)).record.status == job.OK
    fetch = model.run(Submission(0, 1, desc, abort=job.ABORT_FETCH)).record
    assert (fetch.status, fetch.combined) == (job.ABORTED, 0)
    assert not model.harq.valid[2]
    decoding = model.run(Submission(0, 2, desc, abort=job.ABORT_DECODING))
    assert (decoding.record.status, decoding.record.combined, decoding.output) == (job.ABORTED, 1, None)
    assert model.harq.valid[2]


def test_write_error_keeps_decode_results(model):
    code = model.table.codes[0]
    word = encode(code, np.zeros(code.info_symbols, dtype=np.int64))
    model.memory.write(0x1000, noise_free_llrs(code, 0, code.buf_len, word))
    model.write_errors.append((0x9000, 0x9010))
    desc = Descriptor(tag=9, slot=2, e_bits=code.buf_len, in_addr=0x1000, out_addr=0x9000)
    record = model.run(Submission(0, 0, desc)).record
    assert record == Completion(tag=9, ring=0, status=job.WRITE_ERR, index=0, combined=1, iterations=1)


def test_iteration_limit_from_def_iter():
    code = codes.load("n192_r12")
    memory = Memory()
    model = JobModel(memory, def_iter=3)
    model.load_code(0, code)
    rng = np.random.default_rng(0)
    memory.write(0, bytes(int(value) & 0x3F for value in rng.integers(-32, 32, size=code.buf_len)))
    record = model.run(Submission(0, 0, Descriptor(tag=1, e_bits=code.buf_len, out_addr=0x9000))).record
    assert record.status == job.DECODE_FAIL and record.iterations == 3 and record.weight > 0
    record = model.run(Submission(0, 1, Descriptor(tag=2, iter_limit=5, e_bits=code.buf_len,
                                                   out_addr=0x9000))).record
    assert record.iterations == 5


def test_register_reset_values_and_masks():
    regs = Registers()
    assert regs.read(job.ID) == 0x4B4C0104
    assert regs.read(job.STATUS) == 1
    assert regs.read(job.DEF_ITER) == 10 and regs.read(job.CNP_OFFSET) == 3
    assert regs.read(job.IRQ_COALESCE) == 1 and regs.read(job.CPL_SIZE) == 1
    assert all(regs.read(job.RING_SIZE + ring * job.RING_STRIDE) == 1 for ring in range(4))
    assert regs.read(0x0FC) == 0

    regs.write(job.DEF_ITER, 31)
    regs.write(job.DEF_ITER, 0)
    assert regs.read(job.DEF_ITER) == 10
    regs.write(job.DEF_ITER, 30)
    assert regs.read(job.DEF_ITER) == 30
    regs.write(job.CNP_OFFSET, 0xFFFF_FF55, strobe=0x1)
    assert regs.read(job.CNP_OFFSET) == 0x55
    regs.write(job.RING_BASE_LO, 0xFFFF_FFFF)
    assert regs.read(job.RING_BASE_LO) == 0xFFFF_FFE0


def test_ring_registers_locked_while_enabled():
    regs = Registers()
    ring = 2 * job.RING_STRIDE
    regs.write(job.RING_HEAD + ring, 3)
    regs.write(job.RING_SIZE + ring, 4)
    assert regs.read(job.RING_HEAD + ring) == 0 and regs.read(job.RING_SIZE + ring) == 4
    regs.write(job.RING_CTRL + ring, 1)
    regs.write(job.RING_SIZE + ring, 6)
    regs.write(job.RING_BASE_LO + ring, 0x1000)
    assert regs.read(job.RING_SIZE + ring) == 4 and regs.read(job.RING_BASE_LO + ring) == 0


def program(regs, index, code, count=None, cnp=None):
    """Loads a code into table slot index through the registers and commits it. CODE_COUNT is
    left alone for a code whose count is 0, unless a count is given, and CODE_CNP is the code's
    own unless cnp is given."""
    regs.write(job.CODE_SEL, index)
    dim, rm, k0_01, k0_23, entries = job.code_register_values(code)
    for address, value in ((job.CODE_DIM, dim), (job.CODE_RM, rm), (job.CODE_K0_01, k0_01), (job.CODE_K0_23, k0_23)):
        regs.write(address, value)
    if count is not None or code.count:
        regs.write(job.CODE_COUNT, code.count if count is None else count)
    regs.write(job.CODE_CNP, code.cnp if cnp is None else cnp)
    for entry, value in enumerate(entries):
        regs.write(job.entry_address(entry), value)
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    return regs.read(job.CODE_STATUS)


def test_code_commit_reasons():
    names = codes.names()
    assert any(name.startswith("bad_") for name in names), "no refused test codes found"
    for name in names:
        regs = Registers()
        expected = codes.expected_reason(name)
        status = program(regs, 7, codes.load(name))
        assert status == (expected << 4 | (expected == 0)), name


def test_commit_while_valid_is_refused_and_code_kept():
    regs = Registers()
    code = codes.load("n192_r12")
    assert program(regs, 1, code) == 1
    dim = regs.read(job.CODE_DIM)
    regs.write(job.CODE_DIM, 0)
    assert regs.read(job.CODE_DIM) == dim
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == 1 | codes.BUSY << 4
    assert regs.read(job.CODE_ALIGN) == 0xF
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert regs.read(job.CODE_VALID) == 0
