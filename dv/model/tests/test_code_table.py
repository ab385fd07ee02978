"""Code table rules: registers kept through INVALIDATE, locks while valid or BUSY, and REASON 10."""

import pytest

from klmodel import code as codes
from klmodel import job

# CODE_STATUS fields and reasons
VALID = 1
BUSY_BIT = 2
ORDER = 2
DIMENSIONS = 1
BUSY = 10

INDEX = 5
OWN_OFFSET = 1 << 8 | 6 << 16


def status(valid=0, busy=0, reason=0):
    return valid * VALID | busy * BUSY_BIT | reason << 4


def program(regs, index, code, count=None, cnp=None):
    """Writes every register of a code except CODE_COUNT and CODE_CNP, which only a value given here writes."""
    regs.write(job.CODE_SEL, index)
    dim, rm, k0_01, k0_23, entries = job.code_register_values(code)
    for address, value in ((job.CODE_DIM, dim), (job.CODE_RM, rm), (job.CODE_K0_01, k0_01), (job.CODE_K0_23, k0_23)):
        regs.write(address, value)
    if count is not None:
        regs.write(job.CODE_COUNT, count)
    if cnp is not None:
        regs.write(job.CODE_CNP, cnp)
    for entry, value in enumerate(entries):
        regs.write(job.entry_address(entry), value)
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    return regs.read(job.CODE_STATUS)


def register_image(regs):
    addresses = [job.CODE_DIM, job.CODE_RM, job.CODE_K0_01, job.CODE_K0_23, job.CODE_COUNT, job.CODE_CNP]
    addresses += [job.entry_address(entry) for entry in range(codes.TABLE_ENTRIES)]
    return {address: regs.read(address) for address in addresses}


def scribble(regs):
    for address in register_image(regs):
        regs.write(address, 0xFFFF_FFFF)


@pytest.fixture
def weight3_loaded():
    """w3_c1 committed at INDEX, with CODE_COUNT = 66 and an offset of its own in CODE_CNP."""
    regs = job.Registers()
    code = codes.load("w3_c1")
    assert program(regs, INDEX, code, count=len(code.entries), cnp=OWN_OFFSET) == status(valid=1)
    return regs


# registers kept until written
def test_invalidate_keeps_every_code_register(weight3_loaded):
    regs = weight3_loaded
    before = register_image(regs)
    assert before[job.CODE_COUNT] == 66 and before[job.CODE_CNP] == OWN_OFFSET
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert regs.read(job.CODE_STATUS) == status()
    assert not regs.read(job.CODE_VALID) >> INDEX & 1
    assert register_image(regs) == before


def test_weight2_code_on_entry_with_count_zero_needs_no_count():
    regs = job.Registers()
    assert program(regs, INDEX, codes.load("n384_r56")) == status(valid=1)
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert program(regs, INDEX, codes.load("n192_r12")) == status(valid=1)
    assert regs.table.codes[INDEX].entries == codes.load("n192_r12").entries


def test_weight2_code_over_left_over_count_is_refused(weight3_loaded):
    # nb = 24, mb = 4 and 48 entries over 66 entries of mb = 6, so entries 48 to 65 sit in rows 4 and 5
    regs = weight3_loaded
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert program(regs, INDEX, codes.load("n384_r56")) == status(reason=ORDER)
    assert regs.read(job.CODE_COUNT) == 66

    regs.write(job.CODE_COUNT, 0)
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == status(valid=1)
    assert regs.table.codes[INDEX].entries == codes.load("n384_r56").entries


def test_weight2_code_over_left_over_count_with_count_written(weight3_loaded):
    regs = weight3_loaded
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert program(regs, INDEX, codes.load("n384_r56"), count=0) == status(valid=1)


# locks
def test_valid_code_ignores_writes_and_refuses_commit(weight3_loaded):
    regs = weight3_loaded
    before = register_image(regs)
    committed = regs.table.codes[INDEX]
    scribble(regs)
    assert register_image(regs) == before
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == status(valid=1, reason=BUSY)
    assert regs.read(job.CODE_VALID) >> INDEX & 1
    assert regs.table.codes[INDEX] is committed


def test_valid_code_in_use_is_not_busy(weight3_loaded):
    regs = weight3_loaded
    regs.table.hold(INDEX)
    assert regs.read(job.CODE_STATUS) == status(valid=1)


def test_invalidated_code_in_use_is_busy_and_locked(weight3_loaded):
    regs = weight3_loaded
    before = register_image(regs)
    regs.table.hold(INDEX)
    regs.table.hold(INDEX)
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert regs.read(job.CODE_STATUS) == status(busy=1)
    assert not regs.read(job.CODE_VALID) >> INDEX & 1

    scribble(regs)
    assert register_image(regs) == before
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == status(busy=1, reason=BUSY)
    assert not regs.read(job.CODE_VALID) >> INDEX & 1

    # BUSY holds until the last job has left
    regs.table.release(INDEX)
    assert regs.read(job.CODE_STATUS) == status(busy=1, reason=BUSY)
    regs.table.release(INDEX)
    assert regs.read(job.CODE_STATUS) == status(reason=BUSY)

    regs.write(job.CODE_COUNT, 0)
    assert regs.read(job.CODE_COUNT) == 0
    regs.write(job.CODE_COUNT, 66)
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == status(valid=1)


def test_load_of_a_busy_code_is_refused_and_writes_nothing(weight3_loaded):
    regs = weight3_loaded
    before = register_image(regs)
    regs.table.hold(INDEX)
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert regs.table.load(INDEX, codes.load("n192_r12")) == BUSY
    assert register_image(regs) == before
    assert regs.read(job.CODE_STATUS) == status(busy=1, reason=BUSY)


def test_descriptor_on_busy_code_gets_bad_code():
    model = job.JobModel()
    code = codes.load("n192_r12")
    model.load_code(INDEX, code)
    model.table.hold(INDEX)
    model.table.invalidate(INDEX)
    desc = job.Descriptor(code=INDEX, e_bits=code.buf_len)
    assert model.check_descriptor(desc) == job.BAD_CODE


def test_release_without_a_job_is_an_error():
    table = job.CodeTable()
    with pytest.raises(ValueError):
        table.release(0)


# REASON 10 before every other reason
def test_refused_commit_checks_nothing(weight3_loaded, monkeypatch):
    def must_not_run(self):
        raise AssertionError("a refused commit checked the code")

    regs = weight3_loaded
    monkeypatch.setattr(codes.Code, "check", must_not_run)
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == status(valid=1, reason=BUSY)
    regs.table.hold(INDEX)
    regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == status(busy=1, reason=BUSY)


@pytest.mark.parametrize("in_use", [False, True])
def test_busy_wins_over_a_failing_code(weight3_loaded, in_use):
    # the stored count is forced past 72, which a commit that ran would refuse with DIMENSIONS
    regs = weight3_loaded
    table = regs.table
    if in_use:
        table.hold(INDEX)
        regs.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    table.count[INDEX] = 73
    regs.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert regs.read(job.CODE_STATUS) == status(valid=int(not in_use), busy=int(in_use), reason=BUSY)

    if in_use:
        table.release(INDEX)
        regs.write(job.CODE_CTRL, job.CODE_COMMIT)
        assert regs.read(job.CODE_STATUS) == status(reason=DIMENSIONS)
