"""Job-level model of Klatovy-LDPC: registers, code table, descriptors, HARQ and completion records."""

import copy
from dataclasses import dataclass, replace

import numpy as np

from . import decoder, encoder, ratematch
from .code import ACCEPTED, BUSY, KINDS, TABLE_ENTRIES, Code
from .harq import Harq

# register map
ID = 0x000
STATUS = 0x004
DEF_ITER = 0x008
CNP_OFFSET = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
IRQ_COALESCE = 0x018
ABORT = 0x01C
FLUSH = 0x020
SLOT_INVALIDATE = 0x024
SLOT_VALID = 0x028
CODE_VALID = 0x02C
CODE_SEL = 0x040
CODE_DIM = 0x044
CODE_RM = 0x048
CODE_K0_01 = 0x04C
CODE_K0_23 = 0x050
CODE_CTRL = 0x054
CODE_STATUS = 0x058
CODE_COUNT = 0x05C
CODE_CNP = 0x060
CODE_ALIGN = 0x064
CODE_ENTRY = 0x100
CODE_ENTRY_HIGH = 0x300
LOW_ENTRIES = 48
RING_BASE_LO = 0x200
RING_BASE_HI = 0x204
RING_SIZE = 0x208
RING_HEAD = 0x20C
RING_TAIL = 0x210
RING_CTRL = 0x214
RING_STRIDE = 0x20
CPL_BASE_LO = 0x280
CPL_BASE_HI = 0x284
CPL_SIZE = 0x288
CPL_HEAD = 0x28C
CPL_TAIL = 0x290
CPL_CTRL = 0x294

ID_VALUE = 0x4B4C0104
DEF_ITER_RESET = 10
CNP_OFFSET_RESET = 3

IRQ_CPL = 1
IRQ_CPL_WRITE_ERR = 2
IRQ_DESC_ERR = 4

CODE_COMMIT = 1
CODE_INVALIDATE = 2

RINGS = 4
CODES = 16
MAX_ITER = 30
DESC_BYTES = 32
CPL_BYTES = 16

# operations and status codes
DECODE = 0
ENCODE = 1
COSTS = 2

OK = 0
DECODE_FAIL = 1
BAD_DESC = 2
BAD_CODE = 3
DESC_ERR = 4
READ_ERR = 5
WRITE_ERR = 6
ABORTED = 7
FLUSHED = 8

STATUS_NAMES = {
    OK: "OK",
    DECODE_FAIL: "DECODE_FAIL",
    BAD_DESC: "BAD_DESC",
    BAD_CODE: "BAD_CODE",
    DESC_ERR: "DESC_ERR",
    READ_ERR: "READ_ERR",
    WRITE_ERR: "WRITE_ERR",
    ABORTED: "ABORTED",
    FLUSHED: "FLUSHED",
}

# where an abort lands in the life of a job
ABORT_QUEUED = "queued"
ABORT_FETCH = "fetch"
ABORT_DECODING = "decoding"
ABORT_LATE = "late"


def _field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


@dataclass
class Descriptor:
    tag: int = 0
    op: int = DECODE
    code: int = 0
    rv: int = 0
    slot: int = 0
    combine: int = 0
    iter_limit: int = 0
    # received symbols for OP 2
    e_bits: int = 0
    in_addr: int = 0
    out_addr: int = 0
    reserved: bytes = bytes(8)

    def pack(self):
        word0 = (
            (self.tag & 0xFFFF)
            | (self.op & 3) << 16
            | (self.code & 0xF) << 18
            | (self.rv & 3) << 22
            | (self.slot & 0x1F) << 24
            | (self.combine & 1) << 29
        )
        word1 = (self.iter_limit & 0x1F) | (self.e_bits & 0xFFFF) << 16
        return (
            word0.to_bytes(4, "little")
            + word1.to_bytes(4, "little")
            + self.in_addr.to_bytes(8, "little")
            + self.out_addr.to_bytes(8, "little")
            + bytes(self.reserved)
        )

    @classmethod
    def unpack(cls, data):
        data = bytes(data)
        word0 = int.from_bytes(data[0:4], "little")
        word1 = int.from_bytes(data[4:8], "little")
        return cls(
            tag=_field(word0, 0, 16),
            op=_field(word0, 16, 2),
            code=_field(word0, 18, 4),
            rv=_field(word0, 22, 2),
            slot=_field(word0, 24, 5),
            combine=_field(word0, 29, 1),
            iter_limit=_field(word1, 0, 5),
            e_bits=_field(word1, 16, 16),
            in_addr=int.from_bytes(data[8:16], "little"),
            out_addr=int.from_bytes(data[16:24], "little"),
            reserved=data[24:32],
        )


@dataclass(frozen=True)
class Completion:
    tag: int
    ring: int
    status: int
    index: int
    combined: int = 0
    iterations: int = 0
    weight: int = 0
    phase: int = 0

    def pack(self):
        word0 = (self.tag & 0xFFFF) | (self.ring & 3) << 16 | (self.combined & 1) << 18 | (self.status & 0xFF) << 24
        word1 = (self.index & 0xFFFF) | (self.iterations & 0x1F) << 16
        word2 = self.weight & 0xFFFF
        word3 = (self.phase & 1) << 31
        return b"".join(word.to_bytes(4, "little") for word in (word0, word1, word2, word3))

    @classmethod
    def unpack(cls, data):
        words = [int.from_bytes(bytes(data[4 * i : 4 * i + 4]), "little") for i in range(4)]
        return cls(
            tag=_field(words[0], 0, 16),
            ring=_field(words[0], 16, 2),
            combined=_field(words[0], 18, 1),
            status=_field(words[0], 24, 8),
            index=_field(words[1], 0, 16),
            iterations=_field(words[1], 16, 5),
            weight=_field(words[2], 0, 16),
            phase=_field(words[3], 31, 1),
        )

    def without_phase(self):
        return replace(self, phase=0)

    def __str__(self):
        name = STATUS_NAMES.get(self.status, str(self.status))
        return (
            f"tag={self.tag} ring={self.ring} index={self.index} {name} combined={self.combined} "
            f"iterations={self.iterations} weight={self.weight} phase={self.phase}"
        )


def record_reserved_bits(data):
    """Bits of a record image outside every field, which the block writes as 0."""
    words = [int.from_bytes(bytes(data[4 * i : 4 * i + 4]), "little") for i in range(4)]
    masks = (0x00F8_0000, 0xFFE0_0000, 0xFFFF_0000, 0x7FFF_FFFF)
    return [word & mask for word, mask in zip(words, masks)]


def phase_of(position, size_log2):
    """Phase bit of the record written at absolute position (0 = first record after reset)."""
    return 1 - ((position >> size_log2) & 1)


@dataclass
class Submission:
    ring: int
    index: int
    descriptor: Descriptor
    abort: str = None
    desc_error: bool = False
    flushed: bool = False


@dataclass
class JobResult:
    record: Completion
    output: tuple = None
    decisions: np.ndarray = None
    codeword: np.ndarray = None
    slot_values: np.ndarray = None
    costs: np.ndarray = None


def info_bytes(code):
    return ratematch.packed_length(6 * code.info_symbols)


def entry_address(entry):
    if entry < LOW_ENTRIES:
        return CODE_ENTRY + 4 * entry
    return CODE_ENTRY_HIGH + 4 * (entry - LOW_ENTRIES)


def entry_index(address):
    """Entry number of a CODE_ENTRY address, or None."""
    if CODE_ENTRY <= address < CODE_ENTRY + 4 * LOW_ENTRIES:
        return (address - CODE_ENTRY) // 4
    if CODE_ENTRY_HIGH <= address < CODE_ENTRY_HIGH + 4 * (TABLE_ENTRIES - LOW_ENTRIES):
        return LOW_ENTRIES + (address - CODE_ENTRY_HIGH) // 4
    return None


def code_register_values(code):
    """CODE_DIM, CODE_RM, CODE_K0_01, CODE_K0_23 and the CODE_ENTRY words of a code (CODE_COUNT is code.count)."""
    dim = (code.z & 0x7F) | (code.nb & 0x1F) << 8 | (code.mb & 0xF) << 16
    rm = (code.punct & 0x1FF) | (code.shorten & 0x1FF) << 16
    k0_01 = (code.k0[0] & 0xFFF) | (code.k0[1] & 0xFFF) << 16
    k0_23 = (code.k0[2] & 0xFFF) | (code.k0[3] & 0xFFF) << 16
    entries = [
        (row & 0xF) | (col & 0x1F) << 8 | (shift & 0x3F) << 16 | (coef & 0x3F) << 24
        for row, col, shift, coef in code.entries
    ]
    return dim, rm, k0_01, k0_23, entries


class Memory:
    """Byte image built from the buffers a test placed, unwritten bytes read as 0."""

    def __init__(self):
        self.regions = {}

    def write(self, address, data):
        self.regions[address] = bytes(data)

    def read(self, address, length):
        result = bytearray(length)
        for start, data in self.regions.items():
            low = max(start, address)
            high = min(start + len(data), address + length)
            if low < high:
                result[low - address : high - address] = data[low - start : high - start]
        return bytes(result)


def _overlaps(start, length, ranges):
    return any(start < high and low < start + length for low, high in ranges)


class CodeTable:
    """The 16 code-table entries as the register interface sees them."""

    def __init__(self):
        self.dim = [0] * CODES
        self.rm = [0] * CODES
        self.k0 = [[0, 0] for _ in range(CODES)]
        self.count = [0] * CODES
        self.cnp = [0] * CODES
        self.entries = [[0] * TABLE_ENTRIES for _ in range(CODES)]
        self.valid = [False] * CODES
        self.reason = [0] * CODES
        self.codes = [None] * CODES
        self.jobs = [0] * CODES

    def hold(self, index):
        """A job in the block starts to use the code."""
        self.jobs[index] += 1

    def release(self, index):
        """A job that used the code leaves the block."""
        if not self.jobs[index]:
            raise ValueError(f"code {index} released with no job on it")
        self.jobs[index] -= 1

    def busy(self, index):
        # commits take no time here, so only an invalidated code that jobs still use is BUSY
        return not self.valid[index] and self.jobs[index] > 0

    def locked(self, index):
        return self.valid[index] or self.busy(index)

    def aligned(self, index):
        """CODE_ALIGN.ALIGNED: bit r set when the code is valid and k0[r] is a multiple of 6."""
        if not self.valid[index]:
            return 0
        code = self.codes[index]
        return sum(1 << rv for rv in range(4) if ratematch.aligned(code, rv))

    def build(self, index):
        dim, rm = self.dim[index], self.rm[index]
        z, nb, mb = _field(dim, 0, 7), _field(dim, 8, 5), _field(dim, 16, 4)
        k0 = [_field(self.k0[index][0], 0, 12), _field(self.k0[index][0], 16, 12)]
        k0 += [_field(self.k0[index][1], 0, 12), _field(self.k0[index][1], 16, 12)]
        count = _field(self.count[index], 0, 7)
        words = self.entries[index][: min(count or 2 * nb, TABLE_ENTRIES)]
        entries = [(_field(w, 0, 4), _field(w, 8, 5), _field(w, 16, 6), _field(w, 24, 6)) for w in words]
        cnp = self.cnp[index]
        return Code(
            z,
            nb,
            mb,
            entries,
            punct=_field(rm, 0, 9),
            shorten=_field(rm, 16, 9),
            k0=k0,
            count=count,
            kind=KINDS[_field(cnp, 0, 1)],
            offset=_field(cnp, 16, 8) if _field(cnp, 8, 1) else None,
        )

    def commit(self, index, name=None):
        if self.locked(index):
            self.reason[index] = BUSY
            return BUSY
        code = self.build(index)
        code.name = name
        reason = code.check()
        self.reason[index] = reason
        if reason == ACCEPTED:
            self.valid[index] = True
            self.codes[index] = code
        return reason

    def load(self, index, code):
        """Program and commit a code in one step, as a driver would."""
        if not self.locked(index):
            self.dim[index], self.rm[index], k0_01, k0_23, entries = code_register_values(code)
            self.k0[index] = [k0_01, k0_23]
            self.count[index] = code.count
            self.cnp[index] = code.cnp
            self.entries[index][: len(entries)] = entries
        return self.commit(index, code.name)

    def invalidate(self, index):
        self.valid[index] = False
        self.codes[index] = None


class Registers:
    """Register file behaviour that software can observe without traffic."""

    RESET = {
        ID: ID_VALUE,
        STATUS: 1,
        DEF_ITER: DEF_ITER_RESET,
        CNP_OFFSET: CNP_OFFSET_RESET,
        IRQ_STATUS: 0,
        IRQ_ENABLE: 0,
        IRQ_COALESCE: 1,
        SLOT_VALID: 0,
        CODE_VALID: 0,
        CODE_SEL: 0,
        CODE_DIM: 0,
        CODE_RM: 0,
        CODE_K0_01: 0,
        CODE_K0_23: 0,
        CODE_STATUS: 0,
        CODE_COUNT: 0,
        CODE_CNP: 0,
        CPL_BASE_LO: 0,
        CPL_BASE_HI: 0,
        CPL_SIZE: 1,
        CPL_HEAD: 0,
        CPL_TAIL: 0,
        CPL_CTRL: 0,
    }

    # writable bits of the plain RW registers
    MASKS = {
        CNP_OFFSET: 0xFF,
        IRQ_ENABLE: 0x7,
        IRQ_COALESCE: 0xFFFF_00FF,
        CODE_SEL: 0xF,
        CPL_BASE_LO: 0xFFFF_FFF0,
        CPL_BASE_HI: 0xFFFF_FFFF,
        CPL_SIZE: 0xF,
        CPL_TAIL: 0x7FFF,
        CPL_CTRL: 0x1,
    }
    CODE_MASKS = {
        CODE_DIM: 0x000F_1F7F,
        CODE_RM: 0x01FF_01FF,
        CODE_K0_01: 0x0FFF_0FFF,
        CODE_K0_23: 0x0FFF_0FFF,
        CODE_COUNT: 0x7F,
        CODE_CNP: 0x00FF_0101,
    }
    ENTRY_MASK = 0x3F3F_1F0F
    RING_MASKS = {RING_BASE_LO: 0xFFFF_FFE0, RING_BASE_HI: 0xFFFF_FFFF, RING_SIZE: 0xF, RING_HEAD: 0x7FFF, RING_CTRL: 0x1}

    def __init__(self):
        self.values = dict(self.RESET)
        for ring in range(RINGS):
            base = ring * RING_STRIDE
            self.values.update(
                {
                    RING_BASE_LO + base: 0,
                    RING_BASE_HI + base: 0,
                    RING_SIZE + base: 1,
                    RING_HEAD + base: 0,
                    RING_TAIL + base: 0,
                    RING_CTRL + base: 0,
                }
            )
        self.table = CodeTable()

    @staticmethod
    def merge(old, data, strobe, mask):
        byte_mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
        return ((old & ~byte_mask) | (data & byte_mask)) & mask

    def _ring_register(self, address):
        if RING_BASE_LO <= address < RING_BASE_LO + RINGS * RING_STRIDE:
            offset = (address - RING_BASE_LO) % RING_STRIDE + RING_BASE_LO
            if offset in self.RING_MASKS or offset == RING_TAIL:
                return offset, (address - RING_BASE_LO) // RING_STRIDE
        return None, None

    def _code_field(self, address, select):
        table = self.table
        if address == CODE_DIM:
            return table.dim, select
        if address == CODE_RM:
            return table.rm, select
        if address == CODE_COUNT:
            return table.count, select
        if address == CODE_CNP:
            return table.cnp, select
        return table.k0[select], 0 if address == CODE_K0_01 else 1

    def read(self, address):
        select = self.values[CODE_SEL]
        if address in self.CODE_MASKS:
            values, index = self._code_field(address, select)
            return values[index]
        if entry_index(address) is not None:
            return self.table.entries[select][entry_index(address)]
        if address == CODE_STATUS:
            table = self.table
            return int(table.valid[select]) | int(table.busy(select)) << 1 | table.reason[select] << 4
        if address == CODE_ALIGN:
            return self.table.aligned(select)
        if address == CODE_VALID:
            return sum(1 << index for index in range(CODES) if self.table.valid[index])
        return self.values.get(address, 0)

    def write(self, address, data, strobe=0xF):
        select = self.values[CODE_SEL]
        if address == DEF_ITER:
            value = self.merge(self.values[DEF_ITER], data, strobe, 0xFFFF_FFFF)
            if 1 <= value <= MAX_ITER:
                self.values[DEF_ITER] = value
        elif address in self.MASKS:
            self.values[address] = self.merge(self.values[address], data, strobe, self.MASKS[address])
            if address == CPL_SIZE:
                self.values[CPL_HEAD] = 0
                self.values[CPL_TAIL] = 0
        elif address in self.CODE_MASKS:
            if not self.table.locked(select):
                values, index = self._code_field(address, select)
                values[index] = self.merge(values[index], data, strobe, self.CODE_MASKS[address])
        elif entry_index(address) is not None:
            if not self.table.locked(select):
                index = entry_index(address)
                entries = self.table.entries[select]
                entries[index] = self.merge(entries[index], data, strobe, self.ENTRY_MASK)
        elif address == CODE_CTRL:
            value = self.merge(0, data, strobe, 0x3)
            if value & CODE_INVALIDATE:
                self.table.invalidate(select)
            elif value & CODE_COMMIT:
                self.table.commit(select)
        elif address == IRQ_STATUS:
            self.values[IRQ_STATUS] &= ~self.merge(0, data, strobe, 0x7)
        else:
            offset, ring = self._ring_register(address)
            if offset is None or offset == RING_TAIL:
                return
            enabled = self.values[RING_CTRL + ring * RING_STRIDE] & 1
            if offset in (RING_BASE_LO, RING_BASE_HI, RING_SIZE) and enabled:
                return
            self.values[address] = self.merge(self.values[address], data, strobe, self.RING_MASKS[offset])
            if offset == RING_SIZE:
                self.values[RING_HEAD + ring * RING_STRIDE] = 0
                self.values[RING_TAIL + ring * RING_STRIDE] = 0


class JobModel:
    """Runs jobs one at a time in dispatch order and predicts output bytes and completion records.

    Jobs on different HARQ slots do not interact, and a symbol-cost job touches no slot, so any
    dispatch order that keeps the order of jobs on one slot gives the same results.
    """

    def __init__(self, memory=None, def_iter=DEF_ITER_RESET, cnp_offset=CNP_OFFSET_RESET):
        self.memory = memory if memory is not None else Memory()
        self.def_iter = def_iter
        self.cnp_offset = cnp_offset
        self.table = CodeTable()
        self.harq = Harq()
        self.read_errors = []
        self.write_errors = []

    def fork(self):
        other = copy.copy(self)
        other.harq = self.harq.copy()
        return other

    def load_code(self, index, code):
        reason = self.table.load(index, code)
        if reason != ACCEPTED:
            raise ValueError(f"{code!r} refused with reason {reason}")

    def check_descriptor(self, desc):
        if desc.op > COSTS or desc.iter_limit > MAX_ITER or not 1 <= desc.e_bits <= ratematch.MAX_E:
            return BAD_DESC
        if desc.op == COSTS and (desc.combine or desc.e_bits > ratematch.MAX_COST_E):
            return BAD_DESC
        if not self.table.valid[desc.code]:
            return BAD_CODE

        # the RV check needs the committed code, so BAD_CODE wins over it
        if desc.op == COSTS and not ratematch.aligned(self.table.codes[desc.code], desc.rv):
            return BAD_DESC
        return None

    def run(self, submission):
        desc = submission.descriptor
        ring, index = submission.ring, submission.index

        if submission.desc_error:
            return JobResult(Completion(tag=0, ring=ring, status=DESC_ERR, index=index))
        if submission.flushed:
            return JobResult(Completion(tag=desc.tag, ring=ring, status=FLUSHED, index=index))

        status = self.check_descriptor(desc)
        if status is not None:
            return JobResult(Completion(tag=desc.tag, ring=ring, status=status, index=index))
        code = self.table.codes[desc.code]
        if desc.op == DECODE:
            return self._decode(submission, code)
        if desc.op == COSTS:
            return self._decode_costs(submission, code)
        return self._encode(submission, code)

    def _decode(self, submission, code):
        desc = submission.descriptor
        base = dict(tag=desc.tag, ring=submission.ring, index=submission.index)
        combine = bool(desc.combine)

        # a job that never combines hands its slot back untouched
        if submission.abort in (ABORT_QUEUED, ABORT_FETCH):
            self.harq.release(desc.slot, combine)
            return JobResult(Completion(status=ABORTED, **base))
        if _overlaps(desc.in_addr, desc.e_bits, self.read_errors):
            self.harq.release(desc.slot, combine)
            return JobResult(Completion(status=READ_ERR, **base))

        llr_bytes = self.memory.read(desc.in_addr, desc.e_bits)
        staging = ratematch.rx(code, desc.rv, llr_bytes)
        slot_values = self.harq.store(desc.slot, staging, combine)
        if submission.abort == ABORT_DECODING:
            return JobResult(Completion(status=ABORTED, combined=1, **base), slot_values=slot_values)

        soft = ratematch.to_soft(code, slot_values)
        iter_limit = desc.iter_limit or self.def_iter
        decisions, iterations, weight = decoder.decode(code, soft, iter_limit, code.job_offset(self.cnp_offset))
        decisions, iterations, weight = decisions[0], int(iterations[0]), int(weight[0])
        return self._finish(code, desc, base, decisions, iterations, weight, combined=1, slot_values=slot_values)

    def _decode_costs(self, submission, code):
        desc = submission.descriptor
        base = dict(tag=desc.tag, ring=submission.ring, index=submission.index)
        if submission.abort in (ABORT_QUEUED, ABORT_FETCH):
            return JobResult(Completion(status=ABORTED, **base))
        length = ratematch.COST_BYTES * desc.e_bits
        if _overlaps(desc.in_addr, length, self.read_errors):
            return JobResult(Completion(status=READ_ERR, **base))

        costs = ratematch.rx_costs(code, desc.rv, self.memory.read(desc.in_addr, length))
        if submission.abort == ABORT_DECODING:
            return JobResult(Completion(status=ABORTED, **base), costs=costs)

        iter_limit = desc.iter_limit or self.def_iter
        decisions, iterations, weight = decoder.decode_costs(code, costs, iter_limit, code.job_offset(self.cnp_offset))
        decisions, iterations, weight = decisions[0], int(iterations[0]), int(weight[0])
        return self._finish(code, desc, base, decisions, iterations, weight, combined=0, costs=costs)

    def _finish(self, code, desc, base, decisions, iterations, weight, combined, **extra):
        output_bytes = ratematch.pack_symbols(decisions[code.info_index()])
        if _overlaps(desc.out_addr, len(output_bytes), self.write_errors):
            status = WRITE_ERR
            output = None
        else:
            status = OK if weight == 0 else DECODE_FAIL
            output = (desc.out_addr, output_bytes)
        record = Completion(status=status, combined=combined, iterations=iterations, weight=weight, **base)
        return JobResult(record, output=output, decisions=decisions, **extra)

    def _encode(self, submission, code):
        desc = submission.descriptor
        base = dict(tag=desc.tag, ring=submission.ring, index=submission.index)
        if submission.abort == ABORT_QUEUED:
            return JobResult(Completion(status=ABORTED, **base))

        length = info_bytes(code)
        if _overlaps(desc.in_addr, length, self.read_errors):
            return JobResult(Completion(status=READ_ERR, **base))
        info = ratematch.unpack_symbols(self.memory.read(desc.in_addr, length), code.info_symbols)
        codeword = encoder.encode(code, info)
        output_bytes = ratematch.tx(code, desc.rv, desc.e_bits, codeword)
        if _overlaps(desc.out_addr, len(output_bytes), self.write_errors):
            return JobResult(Completion(status=WRITE_ERR, **base), codeword=codeword)
        return JobResult(Completion(status=OK, **base), output=(desc.out_addr, output_bytes), codeword=codeword)

    def run_all(self, submissions):
        return [self.run(submission) for submission in submissions]
