# Testbench of kl_regs: register access, code commit, interrupts and reset
import os
import random
from pathlib import Path

import cocotb
import galois
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import kl_sim
from klmodel import code as codes
from klmodel import job
from klmodel import ratematch
from unit.kl_structs import code_fields, code_kind, code_offset, table_code

CLK_NS = 10

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_regs"
SOURCES = ["rtl/kl_regs.f"]

GF = galois.GF(2**6, irreducible_poly="x^6+x+1")

# CODE_ENTRY reads wait for the RAM clear after reset: 16 codes of 72 entries, 1152 cycles
CLEAR_CYCLES = 1200

# code table registers of column weight 3, from the interface specification
CODE_COUNT = 0x05C
CODE_COUNT_MASK = 0x7F
ENTRY_HIGH = 0x300
LOW_ENTRIES = 48
TABLE_ENTRIES = 72
ID_VALUE = 0x4B4C0104

# check-node kind and per-code offset, from the interface specification
CODE_CNP = 0x060
CODE_CNP_MASK = 0x00FF_0101
CNP_KIND_TEMS = 0x1
CNP_OFFSET_EN = 0x100
CNP_OFFSET_SHIFT = 16
CHECK_NODE = 11

# histogram registers, from the interface specification
HIST_CTRL = 0x030
HIST_CLEAR = 0x034
HIST_BASE = 0x800
HIST_CODE_STRIDE = 0x80
HIST_BINS = 32
HIST_CTRL_MASK = 0xF
STATUS_HIST_BUSY = 0x2

# a window read is answered within 16 cycles of its AR handshake
WINDOW_READ_CYCLES = 16

# The alignment tests take CODE_ALIGN into bits 11:8 of the status they compare, above
# CODE_STATUS's own fields, so one value checks both registers
STATUS_ALIGNED_SHIFT = 8
# "at most a few hundred cycles" for a commit, taken here as 300
COMMIT_CYCLE_LIMIT = 300


class Registers(job.Registers):
    """The register model with HIST_CTRL, which it does not hold, and HIST_CLEAR, which reads 0."""

    RESET = {**job.Registers.RESET, HIST_CTRL: 0}
    MASKS = {**job.Registers.MASKS, HIST_CTRL: HIST_CTRL_MASK}


def code_bus(dut, index):
    return table_code(dut.codes.value, index)


async def start_reset(dut):
    """Assert reset with a falling edge, whatever value the simulator gave rst_n, before the clock runs."""
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0


class Lite:
    """AXI4-Lite manager that drives and samples on the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk

    def idle(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_bready.value = 0
        dut.s_axil_rready.value = 0
        dut.s_axil_awaddr.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = 0
        dut.s_axil_wstrb.value = 0
        dut.s_axil_araddr.value = 0
        dut.s_axil_arprot.value = 0

    async def _send(self, channels):
        """Hold each (valid, ready) pair until its handshake, from the current falling edge."""
        for valid, _ in channels:
            valid.value = 1
        pending = list(channels)
        while pending:
            fired = [pair for pair in pending if pair[1].value == 1]
            await FallingEdge(self.clk)
            for pair in fired:
                pair[0].value = 0
                pending.remove(pair)

    async def _response(self, valid, ready):
        ready.value = 1
        while valid.value != 1:
            await FallingEdge(self.clk)
        await FallingEdge(self.clk)
        ready.value = 0

    async def write(self, addr, data, strb=0xF):
        dut = self.dut
        await FallingEdge(self.clk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = data & 0xFFFFFFFF
        dut.s_axil_wstrb.value = strb
        await self._send(
            [(dut.s_axil_awvalid, dut.s_axil_awready), (dut.s_axil_wvalid, dut.s_axil_wready)]
        )
        dut.s_axil_bready.value = 1
        while dut.s_axil_bvalid.value != 1:
            await FallingEdge(self.clk)
        assert int(dut.s_axil_bresp.value) == 0
        await FallingEdge(self.clk)
        dut.s_axil_bready.value = 0

    async def read(self, addr):
        dut = self.dut
        await FallingEdge(self.clk)
        dut.s_axil_araddr.value = addr
        await self._send([(dut.s_axil_arvalid, dut.s_axil_arready)])
        dut.s_axil_rready.value = 1
        while dut.s_axil_rvalid.value != 1:
            await FallingEdge(self.clk)
        value = int(dut.s_axil_rdata.value)
        assert int(dut.s_axil_rresp.value) == 0
        await FallingEdge(self.clk)
        dut.s_axil_rready.value = 0
        return value


def quiet_inputs(dut):
    dut.dec_entry_req.value = 0
    dut.dec_entry_req_valid.value = 0
    dut.enc_entry_req.value = 0
    dut.enc_entry_req_valid.value = 0
    dut.slot_valid.value = 0
    dut.ring_tail.value = 0
    dut.ring_disable.value = 0
    dut.cpl_head.value = 0
    dut.code_in_use.value = 0
    dut.cpl_written.value = 0
    dut.cpl_write_err.value = 0
    dut.desc_err.value = 0
    dut.idle.value = 1
    dut.hist_rd_req_ready.value = 0
    dut.hist_rd_rsp.value = 0
    dut.hist_rd_rsp_valid.value = 0
    dut.hist_busy.value = 0


class HistStandIn:
    """kl_hist's register side: counters per code and bin, window reads with an optional clear, HIST_CLEAR.

    Requests are taken with a random ready, held low for at most max_wait cycles, and answered
    with a one-cycle pulse after a random latency of up to max_latency cycles. Every request
    and clear is logged with its cycle, which counts rising clock edges, so a value driven on a
    falling edge and one sampled there carry the same cycle.
    """

    def __init__(self, dut, seed=5, max_wait=2, max_latency=6, ready_rate=0.6):
        self.dut = dut
        self.rng = random.Random(seed)
        self.max_wait = max_wait
        self.min_latency = 1
        self.max_latency = max_latency
        self.ready_rate = ready_rate
        self.counts = {}
        self.cycle = 0
        self.requests = []
        self.clears = []
        self.failures = []
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._run())

    def value(self, code, bin_index):
        return self.counts.get((code, bin_index), 0)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def _run(self):
        dut = self.dut
        answers = []
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            dut.hist_rd_rsp_valid.value = 0
            if answers and answers[0][0] <= self.cycle:
                _, count = answers.pop(0)
                dut.hist_rd_rsp.value = count
                dut.hist_rd_rsp_valid.value = 1
            ready = int(self.rng.random() < self.ready_rate or waited >= self.max_wait)
            dut.hist_rd_req_ready.value = ready
            await ReadOnly()
            waited = waited + 1 if dut.hist_rd_req_valid.value == 1 and not ready else 0
            # a read and a clear in the same cycle: the read goes first
            if ready and dut.hist_rd_req_valid.value == 1:
                request = int(dut.hist_rd_req.value)
                code, bin_index, clear = request >> 6, (request >> 1) & 0x1F, request & 1
                self.requests.append((self.cycle, code, bin_index, clear))
                count = self.value(code, bin_index)
                if clear and bin_index != 0:
                    self.counts[(code, bin_index)] = 0
                if answers:
                    self.failures.append(f"cycle {self.cycle}: second window read while one is outstanding")
                answers.append((self.cycle + self.rng.randint(self.min_latency, self.max_latency), count))
            if dut.hist_clear_valid.value == 1:
                mask = int(dut.hist_clear_mask.value)
                self.clears.append((self.cycle, mask))
                for code, bin_index in list(self.counts):
                    if mask >> code & 1:
                        self.counts[(code, bin_index)] = 0


async def start(dut, clear=True):
    lite = Lite(dut)
    lite.idle()
    quiet_inputs(dut)
    dut._hist = HistStandIn(dut)
    await start_reset(dut)
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    if clear:
        await ClockCycles(dut.clk, CLEAR_CYCLES)
    return lite


def all_addresses():
    addresses = list(range(0, 0x60, 4)) + [job.CODE_ENTRY + 4 * e for e in (0, 1, 47)]
    for ring in range(job.RINGS):
        addresses += [0x200 + ring * job.RING_STRIDE + 4 * reg for reg in range(8)]
    addresses += list(range(0x280, 0x2A0, 4))
    addresses += [0x060, 0x0FC, 0x1C0, 0x1FC, 0x2A0, 0x3FC, 0x7FC, 0x800, 0xFFC]
    return addresses


def hist_address(code, bin_index):
    return HIST_BASE + HIST_CODE_STRIDE * code + 4 * bin_index


def model_read(model, addr):
    # registers that only hardware moves read 0 here, which is what the inputs drive
    return model.read(addr) if addr != job.ABORT else 0


@cocotb.test(timeout_time=12_000 * CLK_NS, timeout_unit="ns")
async def reset_values_and_access(dut):
    lite = await start(dut)
    model = Registers()

    for addr in all_addresses():
        assert await lite.read(addr) == model_read(model, addr), f"reset value at {addr:#05x}"

    # write ones, then zeros, and compare with the register model
    for pattern in (0xFFFF_FFFF, 0x0000_0000, 0x5A5A_A5A5):
        for addr in all_addresses():
            if addr in (job.CODE_CTRL, job.ABORT, job.FLUSH, job.SLOT_INVALIDATE, job.CPL_SIZE):
                continue
            if addr in (job.IRQ_STATUS,):
                continue
            await lite.write(addr, pattern)
            model.write(addr, pattern)
            got = await lite.read(addr)
            assert got == model_read(model, addr), f"{addr:#05x} after writing {pattern:#010x}: {got:#x}"


@cocotb.test(timeout_time=4_000 * CLK_NS, timeout_unit="ns")
async def cpl_size_access(dut):
    lite = await start(dut, clear=False)
    model = Registers()
    for pattern in (0x0000_0007, 0xFFFF_FFFF):
        await lite.write(job.CPL_SIZE, pattern)
        model.write(job.CPL_SIZE, pattern)
        assert await lite.read(job.CPL_SIZE) == model.read(job.CPL_SIZE)


@cocotb.test(timeout_time=6_000 * CLK_NS, timeout_unit="ns")
async def byte_strobes(dut):
    lite = await start(dut)
    model = Registers()
    rng = random.Random(3)
    targets = [job.CNP_OFFSET, job.IRQ_COALESCE, job.CODE_DIM, job.CODE_RM, job.CODE_K0_01,
               job.CODE_ENTRY + 8, job.RING_HEAD + 0x40, job.RING_BASE_HI + 0x20, job.CPL_BASE_LO,
               job.DEF_ITER]
    for _ in range(60):
        addr = rng.choice(targets)
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        await lite.write(addr, data, strb)
        model.write(addr, data, strb)
        assert await lite.read(addr) == model.read(addr), f"{addr:#05x} {data:#x} strobe {strb:#x}"


@cocotb.test(timeout_time=4_000 * CLK_NS, timeout_unit="ns")
async def ring_base_locked_while_enabled(dut):
    lite = await start(dut, clear=False)
    model = Registers()
    ring = 2
    base = ring * job.RING_STRIDE
    steps = [
        (job.RING_BASE_LO + base, 0x1234_5660),
        (job.RING_SIZE + base, 5),
        (job.RING_HEAD + base, 7),
        (job.RING_CTRL + base, 1),
        (job.RING_BASE_LO + base, 0xFFFF_FFE0),
        (job.RING_BASE_HI + base, 0xABCD),
        (job.RING_SIZE + base, 9),
        (job.RING_CTRL + base, 0),
        (job.RING_SIZE + base, 3),
    ]
    for addr, data in steps:
        await lite.write(addr, data)
        model.write(addr, data)
        for reg in (job.RING_BASE_LO, job.RING_BASE_HI, job.RING_SIZE, job.RING_HEAD, job.RING_CTRL):
            assert await lite.read(reg + base) == model.read(reg + base), f"{reg + base:#05x}"


@cocotb.test(timeout_time=2_000 * CLK_NS, timeout_unit="ns")
async def hardware_inputs(dut):
    lite = await start(dut, clear=False)
    dut.ring_tail.value = (0x1111 << 45) | (0x2222 << 30) | (0x3333 << 15) | 0x4444
    dut.cpl_head.value = 0x5555
    dut.slot_valid.value = 0x8000_0001
    dut.idle.value = 0
    for ring, tail in enumerate((0x4444, 0x3333, 0x2222, 0x1111)):
        assert await lite.read(job.RING_TAIL + ring * job.RING_STRIDE) == tail
    assert await lite.read(job.CPL_HEAD) == 0x5555
    assert await lite.read(job.SLOT_VALID) == 0x8000_0001
    assert await lite.read(job.STATUS) == 0
    dut.idle.value = 1
    assert await lite.read(job.STATUS) == 1
    dut.hist_busy.value = 1
    assert await lite.read(job.STATUS) == 1 | STATUS_HIST_BUSY
    dut.idle.value = 0
    assert await lite.read(job.STATUS) == STATUS_HIST_BUSY
    dut.hist_busy.value = 0
    dut.idle.value = 1

    # a descriptor read error clears the ring's enable
    await lite.write(job.RING_CTRL + job.RING_STRIDE, 1)
    await FallingEdge(dut.clk)
    dut.ring_disable.value = 0b0010
    await FallingEdge(dut.clk)
    dut.ring_disable.value = 0
    assert await lite.read(job.RING_CTRL + job.RING_STRIDE) == 0


async def pulse(dut, signal, cycles=1):
    await FallingEdge(dut.clk)
    signal.value = 1
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    signal.value = 0


@cocotb.test(timeout_time=3_000 * CLK_NS, timeout_unit="ns")
async def w1c_against_hardware_set(dut):
    lite = await start(dut, clear=False)
    await pulse(dut, dut.desc_err)
    await pulse(dut, dut.cpl_write_err)
    assert await lite.read(job.IRQ_STATUS) == 0b110

    # clear both while hardware sets DESC_ERR in the cycle the write lands
    async def set_on_write():
        while True:
            await FallingEdge(dut.clk)
            if dut.u_irq.clear_valid.value == 1:
                dut.desc_err.value = 1
                await FallingEdge(dut.clk)
                dut.desc_err.value = 0
                return

    watcher = cocotb.start_soon(set_on_write())
    await lite.write(job.IRQ_STATUS, 0b110)
    await watcher
    assert await lite.read(job.IRQ_STATUS) == 0b100

    # a plain clear
    await lite.write(job.IRQ_STATUS, 0b100)
    assert await lite.read(job.IRQ_STATUS) == 0

    # irq follows IRQ_STATUS & IRQ_ENABLE
    await lite.write(job.IRQ_ENABLE, 0b100)
    await pulse(dut, dut.desc_err)
    await ClockCycles(dut.clk, 2)
    assert dut.irq.value == 1
    await lite.write(job.IRQ_ENABLE, 0b011)
    await ClockCycles(dut.clk, 2)
    assert dut.irq.value == 0


@cocotb.test(timeout_time=3_000 * CLK_NS, timeout_unit="ns")
async def read_and_write_in_one_cycle(dut):
    lite = await start(dut, clear=False)
    for addr, old, new in ((job.CNP_OFFSET, 3, 0x55), (job.RING_HEAD, 0, 0x123), (job.CODE_DIM, 0, 0x30620)):
        await FallingEdge(dut.clk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = new
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_araddr.value = addr
        for name in ("awvalid", "wvalid", "arvalid"):
            assert getattr(dut, f"s_axil_{name.replace('valid', 'ready')}").value == 1
            getattr(dut, f"s_axil_{name}").value = 1
        await FallingEdge(dut.clk)
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_rready.value = 1
        dut.s_axil_bready.value = 1
        read_value = None
        wrote = False
        for _ in range(20):
            if dut.s_axil_rvalid.value == 1:
                read_value = int(dut.s_axil_rdata.value)
            if dut.s_axil_bvalid.value == 1:
                wrote = True
            await FallingEdge(dut.clk)
        dut.s_axil_rready.value = 0
        dut.s_axil_bready.value = 0
        assert wrote
        assert read_value == old, f"{addr:#05x}: read {read_value}, expected the old value {old}"
        assert await lite.read(addr) == new


def entry_address(entry):
    if entry < LOW_ENTRIES:
        return job.CODE_ENTRY + 4 * entry
    return ENTRY_HIGH + 4 * (entry - LOW_ENTRIES)


def cnp_word(code):
    """CODE_CNP as software writes it for a code."""
    offset_en, offset = code_offset(code)
    return code_kind(code) * CNP_KIND_TEMS | offset_en * CNP_OFFSET_EN | offset << CNP_OFFSET_SHIFT


async def program(lite, index, code, count=None):
    dim, rm, k0_01, k0_23, entries = job.code_register_values(code)
    await lite.write(job.CODE_SEL, index)
    await lite.write(job.CODE_DIM, dim)
    await lite.write(job.CODE_RM, rm)
    await lite.write(job.CODE_K0_01, k0_01)
    await lite.write(job.CODE_K0_23, k0_23)
    await lite.write(CODE_COUNT, code.count if count is None else count)
    await lite.write(CODE_CNP, cnp_word(code))
    for entry, word in enumerate(entries):
        await lite.write(entry_address(entry), word)


async def commit(lite, dut, aligned=False):
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    return await commit_end(lite, dut, aligned)


def plain_status(status):
    """CODE_STATUS, whose bits above REASON are reserved."""
    assert status >> 8 == 0, f"CODE_STATUS {status:#x} sets reserved bits"
    return status


async def status_and_align(lite):
    """CODE_STATUS with CODE_ALIGN in bits 11:8. ALIGNED may only be set on a valid code."""
    status = plain_status(await lite.read(job.CODE_STATUS))
    aligned = await lite.read(job.CODE_ALIGN)
    assert aligned >> 4 == 0, f"CODE_ALIGN {aligned:#x} sets reserved bits"
    assert status & 1 or not aligned, f"CODE_ALIGN {aligned:#x} on a code that is not valid"
    return status | aligned << STATUS_ALIGNED_SHIFT


async def commit_end(lite, dut, aligned=False):
    """CODE_STATUS of the selected code once BUSY has cleared, with CODE_ALIGN in bits 11:8 when asked for."""
    for _ in range(100):
        status = plain_status(await lite.read(job.CODE_STATUS))
        if not status & 2:
            return await status_and_align(lite) if aligned else status
        await ClockCycles(dut.clk, 5)
    raise AssertionError("commit still busy")


def expected_bus(code):
    return code_fields(code)


def galois_closing(code):
    """Closing value recomputed with galois, as a cross-check of the model."""
    first = code.nb - code.mb
    coef = {(row, col - first): GF(value) for row, col, _, value in code.entries if col >= first}
    mb = code.mb
    w = GF(1)
    for j in range(mb - 1):
        w = w * coef[(j, j)] / coef[(j + 1, j)]
    return int(w * coef[(mb - 1, mb - 1)] + coef[(0, mb - 1)])


def mutants(base):
    """Codes derived from a legal code, one per refuse reason the model gives."""
    entries = [list(entry) for entry in base.entries]
    first = base.nb - base.mb

    def make(entry_list=None, **changes):
        fields = dict(z=base.z, nb=base.nb, mb=base.mb, punct=base.punct, shorten=base.shorten, k0=base.k0)
        fields.update(changes)
        return codes.Code(fields["z"], fields["nb"], fields["mb"], entry_list or entries,
                          punct=fields["punct"], shorten=fields["shorten"], k0=fields["k0"])

    found = []
    found.append(make(z=40))
    swapped = [list(e) for e in entries]
    swapped[0], swapped[1] = swapped[1], swapped[0]
    found.append(make(swapped))
    same = [list(e) for e in entries]
    same[1][0:2] = same[0][0:2]
    found.append(make(same))
    column = [list(e) for e in entries]
    column[0][1] = column[1][1]
    found.append(make(sorted(column)))
    coef_zero = [list(e) for e in entries]
    coef_zero[2][3] = 0
    found.append(make(coef_zero))
    shift = [list(e) for e in entries]
    parity = next(i for i, e in enumerate(shift) if e[1] >= first)
    shift[parity][2] = 1
    found.append(make(shift))
    singular = [list(e) for e in entries]
    b0 = next(i for i, e in enumerate(singular) if e[0] == 0 and e[1] == base.nb - 1)
    for value in range(1, 64):
        singular[b0][3] = value
        if make(singular).check() == codes.SINGULAR:
            break
    found.append(make(singular))
    found.append(make(k0=(0, 0, base.buf_len, 0)))
    found.append(make(punct=base.k // 2, shorten=base.k - base.k // 2))
    return found


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def commit_every_code(dut):
    lite = await start(dut)
    candidates = [(name, codes.load(name)) for name in codes.names()]
    candidates += [(f"mutant{i}", c) for i, c in enumerate(mutants(codes.load("n192_r12")))]
    reasons_seen = set()
    index = 0
    for name, code in candidates:
        expected = code.check()
        assert cnp_word(code) == code.cnp, f"{name}: CODE_CNP {cnp_word(code):#x}, model {code.cnp:#x}"

        # once every entry holds an accepted code, the oldest is invalidated for the next one
        slot = index % job.CODES
        if int(dut.code_valid.value) >> slot & 1:
            await lite.write(job.CODE_SEL, slot)
            await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)

        await program(lite, slot, code)
        status = await commit(lite, dut)
        reason = (status >> 4) & 0xF
        assert reason == expected, f"{name}: reason {reason}, model {expected}"
        assert status & 1 == int(expected == codes.ACCEPTED), f"{name}: valid bit"
        reasons_seen.add(reason)
        if expected == codes.ACCEPTED:
            assert galois_closing(code) == code.closing
            bus = code_bus(dut, slot)
            for field, value in expected_bus(code).items():
                assert bus[field] == value, f"{name}: codes.{field} = {bus[field]}, model {value}"
            assert int(dut.code_valid.value) >> slot & 1
            index += 1
    assert reasons_seen >= set(range(0, 10)) | {CHECK_NODE}, f"reasons covered: {sorted(reasons_seen)}"


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def commit_refused_and_invalidate(dut):
    lite = await start(dut)
    code = codes.load("n192_r12")
    model = Registers()
    await program(lite, 3, code)
    await commit(lite, dut)
    model.table.load(3, code)
    model.values[job.CODE_SEL] = 3

    # a valid code is read-only and refuses a second commit
    await lite.write(job.CODE_DIM, 0)
    model.write(job.CODE_DIM, 0)
    await lite.write(job.CODE_ENTRY, 0)
    model.write(job.CODE_ENTRY, 0)
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    model.write(job.CODE_CTRL, job.CODE_COMMIT)
    for addr in (job.CODE_DIM, job.CODE_ENTRY, job.CODE_STATUS, job.CODE_VALID):
        assert await lite.read(addr) == model.read(addr), f"{addr:#05x}"

    # INVALIDATE with a job still on the code: invalid at once, busy and read-only until it leaves
    dut.code_in_use.value = 1 << 3
    await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    model.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert await lite.read(job.CODE_VALID) == 0
    assert await lite.read(job.CODE_STATUS) == model.read(job.CODE_STATUS) | 2
    await lite.write(job.CODE_DIM, 0)
    assert await lite.read(job.CODE_DIM) == model.read(job.CODE_DIM)
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert (await lite.read(job.CODE_STATUS) >> 4) == codes.BUSY
    dut.code_in_use.value = 0
    assert await lite.read(job.CODE_STATUS) & 2 == 0

    # the code can then be committed again
    status = await commit(lite, dut)
    assert status == 1


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def commit_while_commit_runs(dut):
    lite = await start(dut)
    await program(lite, 5, codes.load("n384_r56"))
    await program(lite, 6, codes.load("n192_r12"))
    await lite.write(job.CODE_SEL, 5)
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    await lite.write(job.CODE_SEL, 6)
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert await lite.read(job.CODE_STATUS) == codes.BUSY << 4
    await lite.write(job.CODE_SEL, 5)
    for _ in range(100):
        status = await lite.read(job.CODE_STATUS)
        if not status & 2:
            break
    assert plain_status(status) == 1


async def entry_reader(dut, port, requests, responses):
    req = getattr(dut, f"{port}_entry_req")
    valid = getattr(dut, f"{port}_entry_req_valid")
    ready = getattr(dut, f"{port}_entry_req_ready")
    rsp_valid = getattr(dut, f"{port}_entry_rsp_valid")
    rsp = getattr(dut, f"{port}_entry_rsp")
    rng = random.Random(port)
    pending = list(requests)

    async def collect():
        while len(responses) < len(requests):
            await FallingEdge(dut.clk)
            if rsp_valid.value == 1:
                responses.append(int(rsp.value))

    collector = cocotb.start_soon(collect())
    await FallingEdge(dut.clk)
    asserted = False
    while pending:
        if asserted or rng.random() < 0.7:
            code, index = pending[0]
            req.value = (code << 7) | index
            valid.value = 1
            asserted = True
            await ReadOnly()
            taken = ready.value == 1
            await FallingEdge(dut.clk)
            if taken:
                pending.pop(0)
                valid.value = 0
                asserted = False
        else:
            await FallingEdge(dut.clk)
    await collector


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def entry_ports(dut):
    lite = await start(dut)
    table = {}
    for index, name in ((1, "n192_r12"), (9, "n384_r56")):
        code = codes.load(name)
        await program(lite, index, code)
        await commit(lite, dut)
        table[index] = code

    rng = random.Random(7)
    dec_requests = [(c, rng.randrange(2 * table[c].nb)) for c in rng.choices([1, 9], k=150)]
    enc_requests = [(c, rng.randrange(2 * table[c].nb)) for c in rng.choices([1, 9], k=150)]
    dec_responses, enc_responses = [], []

    # register reads of the entries compete with both ports
    async def lite_reads():
        await lite.write(job.CODE_SEL, 9)
        for entry in range(0, 48, 5):
            word = await lite.read(job.CODE_ENTRY + 4 * entry)
            assert word == job.code_register_values(table[9])[4][entry]

    reads = cocotb.start_soon(lite_reads())
    dec = cocotb.start_soon(entry_reader(dut, "dec", dec_requests, dec_responses))
    enc = cocotb.start_soon(entry_reader(dut, "enc", enc_requests, enc_responses))
    await dec
    await enc
    await reads

    check_responses(table, dec_requests, dec_responses)
    check_responses(table, enc_requests, enc_responses)


def expected_links(entries):
    """Message half, weight-3 flag and the other block rows of every entry, from its column."""
    rows_of = {}
    for row, col, *_ in entries:
        rows_of.setdefault(col, []).append(row)
    links = []
    for row, col, *_ in entries:
        rows = sorted(rows_of[col])
        others = [other for other in rows if other != row]
        high = others[1] if len(rows) == 3 else others[0]
        links.append((rows.index(row), int(len(rows) == 3), others[0], high))
    return links


def response_word(entry, link):
    row, col, shift, coef = entry
    half, three, low, high = link
    entry_bits = (row << 17) | (col << 12) | (shift << 6) | coef
    return (entry_bits << 11) | (half << 9) | (three << 8) | (low << 4) | high


def check_responses(table, requests, responses):
    assert len(responses) == len(requests)
    for (code, index), value in zip(requests, responses):
        entries = table[code].entries
        expected = response_word(entries[index], expected_links(entries)[index])
        assert value == expected, f"code {code} entry {index}: {value:#010x}, expected {expected:#010x}"


class Table:
    """A code built by the testbench, with the fields the commit derives worked out here with galois."""

    def __init__(self, z, mb, entries, nb=None, punct=0, shorten=0, k0=(0, 0, 0, 0), kind=0, offset=None):
        self.z, self.mb = z, mb
        self.nb = nb if nb is not None else max(col for _, col, _, _ in entries) + 1
        self.entries = sorted(tuple(entry) for entry in entries)
        self.punct, self.shorten, self.k0 = punct, shorten, tuple(k0)
        self.kind, self.offset = kind, offset
        self.count = 0 if len(self.entries) == 2 * self.nb else len(self.entries)

    @property
    def buf_len(self):
        return 6 * (self.nb * self.z - self.punct - self.shorten)

    def parity(self):
        first = self.nb - self.mb
        coef = {(row, col - first): GF(value) for row, col, _, value in self.entries if col >= first}
        a = [coef[(j, j)] for j in range(self.mb)]
        b = [coef[(j, (j - 1) % self.mb)] for j in range(self.mb)]
        return a, b

    def weights(self):
        a, b = self.parity()
        w = [GF(1)]
        for j in range(self.mb - 1):
            w.append(w[j] * a[j] / b[j + 1])
        return w

    def closing(self):
        a, b = self.parity()
        return int(self.weights()[-1] * a[-1] + b[0])

    def bus(self):
        return code_fields(self, weights=[int(w) for w in self.weights()], closing=self.closing())

    def changed(self, remove=(), add=(), **fields):
        """A copy without the entries at the (row, col) keys in remove and with the entries in add."""
        entries = [e for e in self.entries if (e[0], e[1]) not in set(remove)] + list(add)
        values = dict(z=self.z, mb=self.mb, nb=self.nb, punct=self.punct, shorten=self.shorten, k0=self.k0,
                      kind=self.kind, offset=self.offset)
        values.update(fields)
        return Table(values.pop("z"), values.pop("mb"), entries, **values)

    def model_code(self):
        """The same code in the model, for its commit checks."""
        return codes.Code(self.z, self.nb, self.mb, self.entries, punct=self.punct, shorten=self.shorten, k0=self.k0,
                          count=self.count, kind=codes.TEMS if self.kind else codes.EMS, offset=self.offset)


def build_table(z, mb, info_rows, seed, **fields):
    """Information columns on the given block rows and a dual-diagonal parity part with D != 0."""
    rng = random.Random(seed)
    first = len(info_rows)
    info = [(row, col, rng.randrange(z), rng.randrange(1, 64)) for col, rows in enumerate(info_rows)
            for row in rows]
    while True:
        parity = []
        for j in range(mb):
            parity.append((j, first + j, 0, rng.randrange(1, 64)))
            parity.append(((j + 1) % mb, first + j, 0, rng.randrange(1, 64)))
        table = Table(z, mb, info + parity, nb=first + mb, **fields)
        if table.closing() != 0:
            return table


# a mixed code of Z = 16, nb = 6, mb = 3: column 0 of weight 3, columns 1 and 2 of weight 2
SMALL_ROWS = [(0, 1, 2), (0, 2), (1, 2)]

# a mixed code of 60 entries, so that the walks cross from entry 47 to entry 48
LARGE_ROWS = [(r % 8, (r + 3) % 8, (r + 5) % 8) if r % 4 else (r % 8, (r + 4) % 8) for r in range(16)]

# the largest legal code of the review: nb = 24, mb = 6, 18 columns of weight 3, 66 entries
FULL_ROWS = [(c % 6, (c + 1) % 6, (c + 3) % 6) for c in range(18)]


async def commit_table(lite, dut, index, table, count=None):
    await program(lite, index, table, count)
    return await commit(lite, dut)


def check_bus(dut, index, expected, name):
    bus = code_bus(dut, index)
    for field, value in expected.items():
        assert bus[field] == value, f"{name}: codes.{field} = {bus[field]}, expected {value}"


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def weight3_commit_and_links(dut):
    lite = await start(dut)
    tables = {
        2: build_table(16, 3, SMALL_ROWS, seed=1),
        7: build_table(16, 8, LARGE_ROWS, seed=2),
        12: build_table(16, 6, FULL_ROWS, seed=3, punct=16, shorten=32, k0=(0, 300, 1000, 2000)),
    }
    assert len(tables[7].entries) > LOW_ENTRIES and len(tables[12].entries) == 66
    for index, table in tables.items():
        status = await commit_table(lite, dut, index, table)
        assert status == 1, f"code {index}: status {status:#x}"
        check_bus(dut, index, table.bus(), f"code {index}")

    # every entry through both ports, the entry and its link
    requests = [(index, e) for index, table in tables.items() for e in range(len(table.entries))]
    for port in ("dec", "enc"):
        responses = []
        await entry_reader(dut, port, requests, responses)
        check_responses(tables, requests, responses)

    # and the entries through the registers, both windows
    for index, table in tables.items():
        await lite.write(job.CODE_SEL, index)
        words = job.code_register_values(table)[4]
        for entry, word in enumerate(words):
            assert await lite.read(entry_address(entry)) == word, f"code {index} entry {entry}"
        assert await lite.read(CODE_COUNT) == len(words)


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def weight3_refusals(dut):
    lite = await start(dut)
    small = build_table(16, 3, SMALL_ROWS, seed=1)
    four = build_table(16, 4, [(0, 1, 2, 3), (0, 2), (1, 3), (0, 2)], seed=4)
    cases = [
        ("information column of weight 0", small.changed(remove=[(0, 1), (2, 1)]), codes.COLUMN_WEIGHT),
        ("information column of weight 1", small.changed(remove=[(0, 1)]), codes.COLUMN_WEIGHT),
        ("information column of weight 4", four, codes.COLUMN_WEIGHT),
        ("parity column of weight 3", small.changed(add=[(2, 3, 0, 5)]), codes.PARITY),
        ("parity column of weight 1", small.changed(remove=[(1, 3)]), codes.PARITY),
        ("weight-3 column twice in row 1", small.changed(remove=[(2, 0)], add=[(1, 0, 7, 9)]), codes.SAME_ROW),
    ]
    for position, (name, table, reason) in enumerate(cases):
        status = await commit_table(lite, dut, position, table)
        assert status == reason << 4, f"{name}: status {status:#x}, expected reason {reason}"

    # the entry count: over 72, too short, and 0 for a weight-3 code, which then reads 2 nb entries
    for position, (count, reason) in enumerate([(73, codes.DIMENSIONS), (127, codes.DIMENSIONS),
                                                 (12, codes.PARITY), (0, codes.PARITY)], start=len(cases)):
        status = await commit_table(lite, dut, position, small, count)
        assert status == reason << 4, f"CODE_COUNT {count}: status {status:#x}, expected reason {reason}"

    # the same code index then takes the right count
    status = await commit_table(lite, dut, len(cases), small)
    assert status == 1
    check_bus(dut, len(cases), small.bus(), "small code")


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def weight3_entry_windows(dut):
    lite = await start(dut)
    rng = random.Random(17)

    # every entry of two codes, with distinct words, read back through both windows
    words = {code: [rng.getrandbits(32) for _ in range(TABLE_ENTRIES)] for code in (4, 15)}
    for code, values in words.items():
        await lite.write(job.CODE_SEL, code)
        for entry, word in enumerate(values):
            await lite.write(entry_address(entry), word)
    for code, values in words.items():
        await lite.write(job.CODE_SEL, code)
        for entry, word in enumerate(values):
            got = await lite.read(entry_address(entry))
            assert got == word & job.Registers.ENTRY_MASK, f"code {code} entry {entry}: {got:#x}"

    # past entry 71 and between the windows nothing is stored
    for addr in (ENTRY_HIGH + 4 * (TABLE_ENTRIES - LOW_ENTRIES), 0x3FC, 0x1C0, 0x1FC):
        await lite.write(addr, 0xFFFF_FFFF)
        assert await lite.read(addr) == 0, f"{addr:#05x}"
    for entry, word in enumerate(words[15]):
        assert await lite.read(entry_address(entry)) == word & job.Registers.ENTRY_MASK

    # byte strobes on the upper window
    await lite.write(ENTRY_HIGH + 8, 0x0000_0000)
    await lite.write(ENTRY_HIGH + 8, 0x3F3F_1F0F, strb=0b0101)
    assert await lite.read(ENTRY_HIGH + 8) == 0x003F_000F


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def weight3_code_count(dut):
    lite = await start(dut)

    assert await lite.read(job.ID) == ID_VALUE

    # reset 0, seven bits, one per code
    for code in (0, 9):
        await lite.write(job.CODE_SEL, code)
        assert await lite.read(CODE_COUNT) == 0
    await lite.write(job.CODE_SEL, 9)
    await lite.write(CODE_COUNT, 0xFFFF_FFFF)
    assert await lite.read(CODE_COUNT) == CODE_COUNT_MASK
    await lite.write(CODE_COUNT, 0x0000_0142, strb=0b0010)
    assert await lite.read(CODE_COUNT) == CODE_COUNT_MASK
    await lite.write(CODE_COUNT, 0x0000_0042, strb=0b0001)
    assert await lite.read(CODE_COUNT) == 0x42
    await lite.write(job.CODE_SEL, 0)
    assert await lite.read(CODE_COUNT) == 0

    # a release-1.0 code never writes it and commits with 2 nb entries
    code = codes.load("n192_r12")
    dim, rm, k0_01, k0_23, entries = job.code_register_values(code)
    await lite.write(job.CODE_SEL, 1)
    for addr, value in ((job.CODE_DIM, dim), (job.CODE_RM, rm), (job.CODE_K0_01, k0_01),
                        (job.CODE_K0_23, k0_23)):
        await lite.write(addr, value)
    for entry, word in enumerate(entries):
        await lite.write(job.CODE_ENTRY + 4 * entry, word)
    assert await commit(lite, dut) == 1
    assert code_bus(dut, 1)["entries"] == 2 * code.nb

    # ignored while the code is valid, and free again after INVALIDATE
    await lite.write(CODE_COUNT, 15)
    assert await lite.read(CODE_COUNT) == 0
    await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    await lite.write(CODE_COUNT, 15)
    assert await lite.read(CODE_COUNT) == 15


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def weight3_writes_during_link_walk(dut):
    """Register writes to another code keep landing while a commit writes its links."""
    lite = await start(dut)
    table = build_table(16, 6, FULL_ROWS, seed=3)
    other = build_table(16, 8, LARGE_ROWS, seed=2)
    await program(lite, 0, table)
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    await program(lite, 1, other)
    await lite.write(job.CODE_SEL, 0)
    for _ in range(100):
        status = await lite.read(job.CODE_STATUS)
        if not status & 2:
            break
    assert plain_status(status) == 1
    await lite.write(job.CODE_SEL, 1)
    assert await commit(lite, dut) == 1

    tables = {0: table, 1: other}
    requests = [(index, e) for index, t in tables.items() for e in range(len(t.entries))]
    responses = []
    await entry_reader(dut, "dec", requests, responses)
    check_responses(tables, requests, responses)


# every information column of weight 3 and every row of weight 17, as t_n384_r56_w3
W17_ROWS = [tuple(row for row in range(4) if row != col % 4) for col in range(20)]

# rows of weight 22, 22, 12 and 12, the heaviest legal rows
W22_ROWS = [(0, 1, 2 + col % 2) for col in range(20)]

# rows of weight 13, 12, 12 and 12
W13_ROWS = [(0, 1, 2) if col == 1 else (col % 4, (col + 1) % 4) for col in range(20)]

# rows of weight 15, 16, 15 and 2
W2_ROWS = [(0, 1)] * 7 + [(1, 2)] * 7 + [(0, 2)] * 6


def singular(table):
    """The table with the coefficient of b_0 changed so that D = 0."""
    key = (0, table.nb - 1)
    for coef in range(1, 64):
        candidate = table.changed(remove=[key], add=[(0, table.nb - 1, 0, coef)])
        if candidate.closing() == 0:
            return candidate
    raise AssertionError("no coefficient of b_0 gives D = 0")


def first_info_entry(table, row):
    return next(entry for entry in table.entries if entry[0] == row and entry[1] < table.nb - table.mb)


def check_node_cases():
    """(name, table, reason in the interface specification) of codes near the row-weight limits."""
    w17 = build_table(16, 4, W17_ROWS, seed=31, kind=1, offset=5)
    w22 = build_table(16, 4, W22_ROWS, seed=32, kind=1)
    w13 = build_table(16, 4, W13_ROWS, seed=33, offset=0)
    w2 = build_table(16, 4, W2_ROWS, seed=34, kind=1, offset=255)
    row, col, shift, _ = first_info_entry(w13, 1)
    zero_coef = w13.changed(remove=[(row, col)], add=[(row, col, shift, 0)])
    parity = w13.nb - w13.mb
    parity_shift = w13.changed(remove=[(1, parity)], add=[(1, parity, 3, 9)])
    return [
        ("rows of 17 with T-EMS", w17, codes.ACCEPTED),
        ("rows of 17 with EMS", w17.changed(kind=0), CHECK_NODE),
        ("rows of 22 with T-EMS", w22, codes.ACCEPTED),
        ("rows of 22 with EMS", w22.changed(kind=0, offset=17), CHECK_NODE),
        ("a row of 13 with EMS", w13, CHECK_NODE),
        ("a row of 13 with T-EMS", w13.changed(kind=1), codes.ACCEPTED),
        ("small rows with T-EMS", build_table(16, 3, SMALL_ROWS, seed=1, kind=1, offset=2), codes.ACCEPTED),
        ("a row of 2 with T-EMS", w2, codes.ROW_WEIGHT),
        ("a row of 2 and rows of 15 with EMS", w2.changed(kind=0), codes.ROW_WEIGHT),
        ("a row of 13 with EMS and Z = 40", w13.changed(z=40), codes.DIMENSIONS),
        ("a row of 13 with EMS and entries out of order", w13.changed(nb=w13.nb - 1), codes.ORDER),
        ("a row of 13 with EMS and a coefficient 0", zero_coef, codes.ENTRY),
        ("rows of 17 with T-EMS and a coefficient 0",
         w17.changed(remove=[first_info_entry(w17, 2)[:2]], add=[first_info_entry(w17, 2)[:3] + (0,)]),
         codes.ENTRY),
        ("a row of 13 with EMS and a parity shift", parity_shift, codes.PARITY),
        ("a row of 13 with EMS and D = 0", singular(w13), codes.SINGULAR),
        ("rows of 22 with EMS and D = 0", singular(w22.changed(kind=0)), codes.SINGULAR),
        ("a row of 13 with EMS and k0 past L", w13.changed(k0=(0, w13.buf_len, 0, 0)), codes.RATE_MATCH),
        ("rows of 17 with EMS and P + S = K", w17.changed(kind=0, punct=160, shorten=160), codes.RATE_MATCH),
    ]


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def code_cnp_register(dut):
    """CODE_CNP: reset value, fields and byte strobes per code, and the ID of the release that added it."""
    lite = await start(dut)
    model = Registers()
    assert job.ID_VALUE == ID_VALUE, f"the model gives ID {job.ID_VALUE:#x}"
    assert await lite.read(job.ID) == ID_VALUE

    for index in range(16):
        await lite.write(job.CODE_SEL, index)
        assert await lite.read(CODE_CNP) == 0, f"code {index}: CODE_CNP after reset"

    writes = [(3, 0xFFFF_FFFF, 0xF), (4, 0x1234_5678, 0xF), (4, 0xFFFF_FFFF, 0b0100), (9, 0xFFFF_FFFF, 0b1011),
              (9, 0x00AB_0000, 0b0100), (15, 0x0000_0101, 0b0010), (0, 0xFF00_FEFE, 0xF)]
    for index, data, strobe in writes:
        await lite.write(job.CODE_SEL, index)
        model.write(job.CODE_SEL, index)
        await lite.write(CODE_CNP, data, strobe)
        model.write(CODE_CNP, data, strobe)
    for index in (0, 3, 4, 9, 15, 7):
        await lite.write(job.CODE_SEL, index)
        model.write(job.CODE_SEL, index)
        got = await lite.read(CODE_CNP)
        assert got == model.read(CODE_CNP), f"code {index}: CODE_CNP {got:#010x}, model {model.read(CODE_CNP):#010x}"
    await lite.write(job.CODE_SEL, 3)
    assert await lite.read(CODE_CNP) == CODE_CNP_MASK
    await lite.write(job.CODE_SEL, 9)
    assert await lite.read(CODE_CNP) == 0x00AB_0101


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def code_cnp_lock(dut):
    """CODE_CNP is locked while its code is valid or BUSY and keeps its value through INVALIDATE."""
    lite = await start(dut)
    table = build_table(16, 4, W17_ROWS, seed=31, kind=1, offset=5)
    written = cnp_word(table)
    assert written == 0x0005_0101

    # locked while the code's own commit runs
    await program(lite, 6, table)
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    await lite.write(CODE_CNP, 0x0077_0000)
    assert await lite.read(job.CODE_STATUS) & 2, "the commit ended before the CODE_CNP write could be checked"
    assert await commit_end(lite, dut) == 1
    assert await lite.read(CODE_CNP) == written
    check_bus(dut, 6, table.bus(), "code 6 after its commit")

    # locked while valid, kept through INVALIDATE
    await lite.write(CODE_CNP, 0)
    assert await lite.read(CODE_CNP) == written
    await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert await lite.read(CODE_CNP) == written
    assert await lite.read(job.CODE_VALID) == 0

    # locked while a job still uses the invalidated code
    assert await commit_table(lite, dut, 6, table) == 1
    dut.code_in_use.value = 1 << 6
    await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    await lite.write(CODE_CNP, 0x0033_0100)
    assert await lite.read(job.CODE_STATUS) & 2
    assert await lite.read(CODE_CNP) == written
    dut.code_in_use.value = 0
    await lite.write(CODE_CNP, 0x0033_0101)
    assert await lite.read(CODE_CNP) == 0x0033_0101

    # the new value reaches the code struct at the next commit
    assert await commit(lite, dut) == 1
    check_bus(dut, 6, table.changed(offset=0x33).bus(), "code 6 committed again")

    # another code's CODE_CNP is free while code 6 is valid
    await lite.write(job.CODE_SEL, 7)
    await lite.write(CODE_CNP, 0x0044_0101)
    assert await lite.read(CODE_CNP) == 0x0044_0101
    await lite.write(job.CODE_SEL, 6)
    assert await lite.read(CODE_CNP) == 0x0033_0101


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def check_node_refusals(dut):
    """Row weights against the check-node kind, CHECK_NODE against the other reasons, and the
    kind and offset of every accepted code on the code struct."""
    lite = await start(dut)
    cases = check_node_cases()
    for index, (name, table, reason) in enumerate(cases):
        expected = table.model_code().check()
        assert expected == reason, f"{name}: the model gives reason {expected}, the specification {reason}"
        status = await commit_table(lite, dut, index % 16, table)
        assert status >> 4 == reason and status & 1 == int(reason == codes.ACCEPTED), (
            f"{name}: status {status:#x}, expected reason {reason}")
        if reason == codes.ACCEPTED:
            check_bus(dut, index % 16, table.bus(), name)
            assert int(dut.code_valid.value) >> (index % 16) & 1
            await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def check_node_busy_first(dut):
    """REASON 10 comes ahead of CHECK_NODE, on a valid code and during another code's commit."""
    lite = await start(dut)
    w17 = build_table(16, 4, W17_ROWS, seed=31, kind=1, offset=5)
    w13 = build_table(16, 4, W13_ROWS, seed=33)
    assert await commit_table(lite, dut, 1, w17) == 1
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert plain_status(await lite.read(job.CODE_STATUS)) == (codes.BUSY << 4) | 1
    check_bus(dut, 1, w17.bus(), "code 1 after a refused commit")

    await program(lite, 2, w17)
    await program(lite, 3, w13)
    await lite.write(job.CODE_SEL, 2)
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    await lite.write(job.CODE_SEL, 3)
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    assert await lite.read(job.CODE_STATUS) == codes.BUSY << 4
    await lite.write(job.CODE_SEL, 2)
    assert await commit_end(lite, dut) == 1
    await lite.write(job.CODE_SEL, 3)
    assert await lite.read(job.CODE_STATUS) == codes.BUSY << 4
    assert await commit(lite, dut) == CHECK_NODE << 4


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def invalidate_during_commit(dut):
    """An INVALIDATE of the code whose commit runs is ignored, one of another code acts at once."""
    lite = await start(dut)
    w17 = build_table(16, 4, W17_ROWS, seed=31, kind=1, offset=5)
    for index, table, reason in ((2, w17, codes.ACCEPTED), (3, w17.changed(kind=0), CHECK_NODE)):
        await program(lite, index, table)
        await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
        await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        assert await lite.read(job.CODE_STATUS) & 2, f"code {index}: the commit ended before the INVALIDATE"
        status = await commit_end(lite, dut)
        assert status == (reason << 4) | int(reason == codes.ACCEPTED), f"code {index}: status {status:#x}"
        valid = int(reason == codes.ACCEPTED) << index
        assert await lite.read(job.CODE_VALID) & (1 << index) == valid, f"code {index}: CODE_VALID"
    check_bus(dut, 2, w17.bus(), "code 2")

    # a second INVALIDATE once BUSY has cleared acts
    await lite.write(job.CODE_SEL, 2)
    await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert await lite.read(job.CODE_VALID) & 0b100 == 0
    assert await lite.read(job.CODE_STATUS) & 3 == 0

    # the commit of code 5 runs while code 4 is invalidated
    assert await commit_table(lite, dut, 4, build_table(16, 3, SMALL_ROWS, seed=1)) == 1
    await program(lite, 5, build_table(16, 4, W22_ROWS, seed=32, kind=1))
    await lite.write(job.CODE_CTRL, job.CODE_COMMIT)
    await lite.write(job.CODE_SEL, 4)
    await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    assert await lite.read(job.CODE_VALID) & 0b1_0000 == 0
    await lite.write(job.CODE_SEL, 5)
    assert await lite.read(job.CODE_STATUS) & 2, "the commit of code 5 ended before the INVALIDATE of code 4"
    assert await commit_end(lite, dut) == 1
    assert await lite.read(job.CODE_VALID) & 0b11_0000 == 0b10_0000


def coalesce_reference(events, count, timer, cycles):
    """Cycles at which IRQ_STATUS.CPL becomes visible, given record pulses at the listed cycles."""
    target = count or 1
    pending = 0
    first = None
    sets = []
    for cycle in range(cycles):
        if cycle in events:
            pending += 1
            if pending == 1:
                first = cycle
        fire = pending and (pending >= target or (timer and cycle - first + 1 >= timer))
        if fire:
            sets.append(cycle + 1)
            pending = 0
    return sets


@cocotb.test(timeout_time=20_000 * CLK_NS, timeout_unit="ns")
async def interrupt_coalescing(dut):
    lite = await start(dut, clear=False)
    await lite.write(job.IRQ_ENABLE, 1)
    rng = random.Random(11)
    for count, timer in ((0, 0), (1, 0), (4, 0), (3, 25), (200, 40), (6, 1), (2, 7)):
        await lite.write(job.IRQ_COALESCE, count | timer << 16)
        await lite.write(job.IRQ_STATUS, 1)
        events = sorted(rng.sample(range(5, 300), 30))
        expected = coalesce_reference(set(events), count, timer, 400)
        await FallingEdge(dut.clk)
        seen = []
        for cycle in range(400):
            dut.cpl_written.value = int(cycle in events)
            await ReadOnly()
            if dut.u_irq.cpl_set.value == 1:
                seen.append(cycle + 1)
            await FallingEdge(dut.clk)
        dut.cpl_written.value = 0
        assert seen == expected, f"COUNT {count} TIMER {timer}: {seen} != {expected}"
        if expected:
            assert await lite.read(job.IRQ_STATUS) & 1
            assert dut.irq.value == 1
        # records still counted when the test moves on are flushed by a count of 1
        await lite.write(job.IRQ_COALESCE, 1)
        await pulse(dut, dut.cpl_written)


@cocotb.test(timeout_time=3_000 * CLK_NS, timeout_unit="ns")
async def access_right_after_reset(dut):
    lite = Lite(dut)
    lite.idle()
    quiet_inputs(dut)
    dut._hist = HistStandIn(dut)
    await start_reset(dut)
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)

    # offer a write and a read while reset is low and in the first cycle after it
    dut.s_axil_awaddr.value = job.CNP_OFFSET
    dut.s_axil_wdata.value = 0x21
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_araddr.value = job.ID
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_arvalid.value = 1
    for _ in range(2):
        assert dut.s_axil_awready.value == 0
        assert dut.s_axil_wready.value == 0
        assert dut.s_axil_arready.value == 0
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    assert dut.s_axil_awready.value == 0 and dut.s_axil_arready.value == 0
    pending = {"aw": True, "w": True, "ar": True}
    for _ in range(10):
        fired = [name for name in pending if pending[name] and getattr(dut, f"s_axil_{name}ready").value == 1]
        await FallingEdge(dut.clk)
        for name in fired:
            pending[name] = False
            getattr(dut, f"s_axil_{name}valid").value = 0
    assert not any(pending.values())
    dut.s_axil_rready.value = 1
    dut.s_axil_bready.value = 1
    read_value = None
    for _ in range(10):
        if dut.s_axil_rvalid.value == 1:
            read_value = int(dut.s_axil_rdata.value)
        await FallingEdge(dut.clk)
    assert read_value == job.ID_VALUE
    dut.s_axil_rready.value = 0
    dut.s_axil_bready.value = 0
    assert await lite.read(job.CNP_OFFSET) == 0x21

    # CODE_ENTRY waits for the RAM clear and then reads 0
    await lite.write(job.CODE_ENTRY + 4 * 47, 0xFFFF_FFFF)
    assert await lite.read(job.CODE_ENTRY + 4 * 47) == job.Registers.ENTRY_MASK
    assert await lite.read(job.CODE_ENTRY + 4 * 46) == 0


def run(testcase=None, sim=None, name="default"):
    kl_sim.run_cocotb(
        toplevel="kl_regs",
        sources=SOURCES,
        test_module="test_kl_regs",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=21,
        testcase=testcase,
        sim=sim,
    )
    # assertion messages do not always end the simulator with an error code
    log = BUILD / name / kl_sim._sim_name(sim) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines()
              if line.lstrip().startswith(("ERROR", "%Error"))]
    assert not errors, "\n".join(errors[:10])


@cocotb.test(timeout_time=4_000 * CLK_NS, timeout_unit="ns")
async def abort_command(dut):
    """A write to ABORT gives one abort with its tag; the same offset in a ring group gives none."""
    lite = await start(dut)
    tags = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.abort_valid.value == 1:
                tags.append(int(dut.abort_tag.value))

    cocotb.start_soon(watch())
    await lite.write(job.ABORT, 0x1234_ABCD)
    await ClockCycles(dut.clk, 4)
    assert tags == [0xABCD], f"aborts seen {tags}"

    tags.clear()
    for address in (job.RING_BASE_LO + job.ABORT, job.RING_BASE_LO + 2 * job.RING_STRIDE + job.ABORT,
                    job.CPL_BASE_LO + job.ABORT):
        await lite.write(address, 0x5555)
    await ClockCycles(dut.clk, 4)
    assert tags == [], f"aborts seen {tags}"


async def offer(dut, write=None, read=None):
    """Offer AW and W (write = (addr, data, strobe)) and AR in one cycle and return the handshake cycle.

    The port must accept them at once, which it does when no access is waiting.
    """
    await FallingEdge(dut.clk)
    names = []
    if write is not None:
        addr, data, strobe = write
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strobe
        names += ["aw", "w"]
    if read is not None:
        dut.s_axil_araddr.value = read
        names.append("ar")
    for name in names:
        assert getattr(dut, f"s_axil_{name}ready").value == 1, f"{name} not ready"
        getattr(dut, f"s_axil_{name}valid").value = 1
    cycle = dut._hist.cycle
    await FallingEdge(dut.clk)
    for name in names:
        getattr(dut, f"s_axil_{name}valid").value = 0
    return cycle


async def collect(dut, reads=0, writes=0, limit=60):
    """Take the R and B responses that follow offer() and return the read data and R cycles."""
    dut.s_axil_rready.value = 1
    dut.s_axil_bready.value = 1
    data, cycles = [], []
    for _ in range(limit):
        await ReadOnly()
        if dut.s_axil_rvalid.value == 1:
            data.append(int(dut.s_axil_rdata.value))
            cycles.append(dut._hist.cycle)
        if dut.s_axil_bvalid.value == 1:
            writes -= 1
        await FallingEdge(dut.clk)
        if len(data) == reads and writes <= 0:
            break
    dut.s_axil_rready.value = 0
    dut.s_axil_bready.value = 0
    assert len(data) == reads and writes <= 0, f"{len(data)} of {reads} reads, {writes} writes unanswered"
    return data, cycles


def hist_ctrl_bus(dut):
    value = int(dut.hist_ctrl.value)
    return {"enable": value >> 2 & 1, "filter": value & 3}


@cocotb.test(timeout_time=20_000 * CLK_NS, timeout_unit="ns")
async def hist_registers(dut):
    """HIST_CTRL fields and byte strobes, HIST_CLEAR pulses and masks, ID and STATUS."""
    lite = await start(dut, clear=False)
    hist = dut._hist
    model = Registers()
    assert await lite.read(job.ID) == ID_VALUE
    assert await lite.read(HIST_CTRL) == 0
    assert await lite.read(HIST_CLEAR) == 0
    rng = random.Random(13)
    for _ in range(40):
        data, strobe = rng.getrandbits(32), rng.randrange(16)
        await lite.write(HIST_CTRL, data, strobe)
        model.write(HIST_CTRL, data, strobe)
        expected = model.read(HIST_CTRL)
        assert await lite.read(HIST_CTRL) == expected, f"{data:#x} strobe {strobe:#x}"
        assert hist_ctrl_bus(dut) == {"enable": expected & 1, "filter": expected >> 1 & 3}
    assert not hist.clears

    # HIST_CLEAR acts on byte 0 or 1 and keeps only the written bytes of the mask
    for data, strobe in ((0xFFFF_FFFF, 0xF), (0x0000_A5C3, 0x1), (0x0000_A5C3, 0x2), (0xFFFF_FFFF, 0xC),
                         (0x1234_8001, 0x3), (0xFFFF_0000, 0x4)):
        before = len(hist.clears)
        await lite.write(HIST_CLEAR, data, strobe)
        await ClockCycles(dut.clk, 2)
        byte_mask = (0xFF if strobe & 1 else 0) | (0xFF00 if strobe & 2 else 0)
        expected = [data & byte_mask] if strobe & 3 else []
        assert [mask for _, mask in hist.clears[before:]] == expected, f"{data:#x} strobe {strobe:#x}"
    assert await lite.read(HIST_CLEAR) == 0

    # the clear and the new HIST_CTRL reach kl_hist in the cycle after AW and W are accepted
    await lite.write(HIST_CTRL, 0)
    for addr, data in ((HIST_CLEAR, 0x0001), (HIST_CTRL, 0x5), (HIST_CTRL, 0x2)):
        seen = []

        async def watch():
            await FallingEdge(dut.clk)
            for _ in range(6):
                await ReadOnly()
                seen.append((hist.cycle, int(dut.hist_clear_valid.value), hist_ctrl_bus(dut)))
                await FallingEdge(dut.clk)

        watcher = cocotb.start_soon(watch())
        accepted = await offer(dut, write=(addr, data, 0xF))
        await watcher
        await collect(dut, writes=1)
        acting = {cycle: (valid, ctrl) for cycle, valid, ctrl in seen}[accepted + 1]
        if addr == HIST_CLEAR:
            assert acting[0] == 1, f"clear not in the cycle after AW and W: {seen}"
            assert sum(valid for _, valid, _ in seen) == 1, f"clear pulse {seen}"
        else:
            assert acting[1] == {"enable": data & 1, "filter": data >> 1 & 3}, f"HIST_CTRL {data:#x}: {seen}"
            before = {cycle: ctrl for cycle, _, ctrl in seen}[accepted]
            assert before != acting[1], f"HIST_CTRL {data:#x} already out before it acted: {seen}"
    assert not hist.requests
    assert not hist.failures, hist.failures


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def hist_window_reads(dut):
    """Window reads carry code, bin and READ_CLEAR and are answered within 16 cycles, writes are ignored."""
    lite = await start(dut, clear=False)
    hist = dut._hist
    rng = random.Random(17)
    for code in range(16):
        for bin_index in range(HIST_BINS):
            hist.counts[(code, bin_index)] = rng.getrandbits(32) if bin_index else 0
    hist.counts[(3, 7)] = 0xFFFF_FFFF

    targets = [(3, 7), (0, 0), (0, 1), (15, 31), (8, 16)] + [(rng.randrange(16), rng.randrange(32)) for _ in range(40)]
    for index, (code, bin_index) in enumerate(targets):
        read_clear = index % 3 == 1
        await lite.write(HIST_CTRL, 0x8 if read_clear else 0x1)
        expected = hist.value(code, bin_index)
        before = len(hist.requests)
        accepted = await offer(dut, read=hist_address(code, bin_index))
        data, cycles = await collect(dut, reads=1)
        assert data == [expected], f"HIST[{code}][{bin_index}] read {data[0]:#x}, expected {expected:#x}"
        assert cycles[0] - accepted <= WINDOW_READ_CYCLES, f"answered {cycles[0] - accepted} cycles after AR"
        assert [request[1:] for request in hist.requests[before:]] == [(code, bin_index, int(read_clear))]
        if read_clear and bin_index:
            assert await lite.read(hist_address(code, bin_index)) == 0

    # kl_hist takes a read at once and answers three cycles later: R is valid seven cycles after AR
    hist.ready_rate, hist.min_latency, hist.max_latency = 1.0, 3, 3
    for code, bin_index in ((1, 2), (14, 30)):
        accepted = await offer(dut, read=hist_address(code, bin_index))
        _, cycles = await collect(dut, reads=1)
        assert cycles[0] - accepted == 7, f"R valid {cycles[0] - accepted} cycles after AR"
    hist.ready_rate, hist.min_latency, hist.max_latency = 0.6, 1, 6

    # the answer waits for rready and stays put
    hist.counts[(5, 9)] = 0x1234_5678
    await offer(dut, read=hist_address(5, 9))
    await ClockCycles(dut.clk, 30)
    await FallingEdge(dut.clk)
    assert dut.s_axil_rvalid.value == 1 and int(dut.s_axil_rdata.value) == 0x1234_5678
    data, _ = await collect(dut, reads=1)
    assert data == [0x1234_5678]

    # writes to the window are answered OKAY and change nothing
    requests = len(hist.requests)
    for addr in (hist_address(5, 9), hist_address(0, 0), 0xFFC):
        await lite.write(addr, 0)
    assert len(hist.requests) == requests and not hist.clears
    assert await lite.read(hist_address(5, 9)) == 0x1234_5678

    # the rest of the map does not reach the window
    for addr in (0x7FC, 0x030, 0x034, 0x3FC):
        await lite.read(addr)
    assert len(hist.requests) == requests + 1
    assert not hist.failures, hist.failures


@cocotb.test(timeout_time=20_000 * CLK_NS, timeout_unit="ns")
async def hist_read_ordering(dut):
    """A read accepted with a HIST_CLEAR's AW and W reaches kl_hist first, a later one after it.

    A read accepted with a HIST_CTRL write's AW and W uses the old READ_CLEAR, because the read is
    served first.
    """
    lite = await start(dut, clear=False)
    hist = dut._hist
    hist.counts.update({(2, 4): 40, (2, 5): 50, (6, 1): 61})

    # READ_CLEAR: old value for a read accepted with the write, new value for the next one
    for old, new in ((0, 1), (1, 0)):
        await lite.write(HIST_CTRL, old << 3)
        before = len(hist.requests)
        await offer(dut, write=(HIST_CTRL, new << 3, 0x1), read=hist_address(6, 1))
        await collect(dut, reads=1, writes=1)
        await lite.read(hist_address(6, 1))
        assert [request[3] for request in hist.requests[before:]] == [old, new], hist.requests[before:]
        hist.counts[(6, 1)] = 61
    await lite.write(HIST_CTRL, 0)

    for trial in range(6):
        hist.counts.update({(2, 4): 40 + trial, (2, 5): 50 + trial})
        # same cycle: the read returns the value before the clear
        before, clears = len(hist.requests), len(hist.clears)
        accepted = await offer(dut, write=(HIST_CLEAR, 1 << 2, 0x3), read=hist_address(2, 4))
        data, _ = await collect(dut, reads=1, writes=1)
        assert data == [40 + trial], f"read with the clear returned {data}"
        (request_cycle, *_), = hist.requests[before:]
        (clear_cycle, mask), = hist.clears[clears:]
        assert mask == 1 << 2
        assert request_cycle <= clear_cycle, f"read at cycle {request_cycle}, clear at {clear_cycle}"
        assert clear_cycle - accepted <= 2 * WINDOW_READ_CYCLES

        # AW and W one cycle before the AR: the clear acts first and the read returns 0
        hist.counts[(2, 5)] = 50 + trial
        before, clears = len(hist.requests), len(hist.clears)
        await FallingEdge(dut.clk)
        dut.s_axil_awaddr.value = HIST_CLEAR
        dut.s_axil_wdata.value = 1 << 2
        dut.s_axil_wstrb.value = 0x1
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        await FallingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_araddr.value = hist_address(2, 5)
        dut.s_axil_arvalid.value = 1
        assert dut.s_axil_arready.value == 1
        await FallingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
        data, _ = await collect(dut, reads=1, writes=1)
        assert data == [0], f"read after the clear returned {data}"
        (request_cycle, *_), = hist.requests[before:]
        (clear_cycle, _), = hist.clears[clears:]
        assert request_cycle > clear_cycle, f"read at cycle {request_cycle}, clear at {clear_cycle}"
    assert not hist.failures, hist.failures


async def wait_for(dut, signal, limit=40):
    """Wait on falling edges until signal is 1."""
    for _ in range(limit):
        if signal.value == 1:
            return
        await FallingEdge(dut.clk)
    raise AssertionError(f"{signal._name} not asserted within {limit} cycles")


async def hold_read_response(dut):
    """Read ID and leave its answer waiting on the R channel with RREADY low."""
    await offer(dut, read=job.ID)
    await wait_for(dut, dut.s_axil_rvalid)


async def hold_write_response(dut, addr=job.DEF_ITER, data=7):
    """Write a register and leave its answer waiting on the B channel with BREADY low."""
    await offer(dut, write=(addr, data, 0xF))
    await wait_for(dut, dut.s_axil_bvalid)


async def settle(dut, cycles):
    """Let cycles pass and stop on a falling edge, where collect() expects to start."""
    await ClockCycles(dut.clk, cycles)
    await FallingEdge(dut.clk)


def window_before_clear(hist, requests, clears):
    (request_cycle, *_), = hist.requests[requests:]
    (clear_cycle, _), = hist.clears[clears:]
    return request_cycle < clear_cycle


@cocotb.test(timeout_time=6_000 * CLK_NS, timeout_unit="ns")
async def write_behind_stalled_read(dut):
    """A write accepted after a read, or with it, waits while R is held and the read sees the old value."""
    lite = await start(dut, clear=False)
    hist = dut._hist
    window = hist_address(3, 7)
    assert window == 0x99C

    # AR of the window one cycle ahead of a HIST_CLEAR, behind an R that is held
    hist.counts[(3, 7)] = 5
    await hold_read_response(dut)
    requests, clears = len(hist.requests), len(hist.clears)
    await offer(dut, read=window)
    await offer(dut, write=(HIST_CLEAR, 0x8, 0xF))
    await settle(dut, 20)
    assert len(hist.requests) == requests and len(hist.clears) == clears, "access ran while R was held"
    data, _ = await collect(dut, reads=2, writes=1)
    assert data == [job.ID_VALUE, 5], f"read {data}"
    assert window_before_clear(hist, requests, clears), f"{hist.requests[requests:]} {hist.clears[clears:]}"
    assert await lite.read(window) == 0

    # the same with AR and the clear's AW and W in one cycle
    hist.counts[(3, 7)] = 5
    await hold_read_response(dut)
    requests, clears = len(hist.requests), len(hist.clears)
    await offer(dut, write=(HIST_CLEAR, 0x8, 0xF), read=window)
    await settle(dut, 20)
    data, _ = await collect(dut, reads=2, writes=1)
    assert data == [job.ID_VALUE, 5], f"read {data}"
    assert window_before_clear(hist, requests, clears)
    assert await lite.read(window) == 0

    # HIST_CTRL read and written in one cycle behind a held R
    model = Registers()
    for old, new in ((0x5, 0xF), (0xF, 0x2)):
        await lite.write(HIST_CTRL, old)
        model.write(HIST_CTRL, old)
        await hold_read_response(dut)
        await offer(dut, write=(HIST_CTRL, new, 0xF), read=HIST_CTRL)
        await settle(dut, 20)
        data, _ = await collect(dut, reads=2, writes=1)
        assert data == [job.ID_VALUE, model.read(HIST_CTRL)], f"HIST_CTRL {old:#x} then {new:#x}: read {data}"
        model.write(HIST_CTRL, new)
        assert await lite.read(HIST_CTRL) == model.read(HIST_CTRL)
    await lite.write(HIST_CTRL, 0)
    assert not hist.failures, hist.failures


@cocotb.test(timeout_time=6_000 * CLK_NS, timeout_unit="ns")
async def read_behind_stalled_write(dut):
    """A read accepted after a write waits while B is held and sees the write, one accepted with it does not."""
    lite = await start(dut, clear=False)
    hist = dut._hist
    window = hist_address(3, 7)

    # HIST_CLEAR held behind a B, then a window read of a cleared code
    hist.counts[(3, 7)] = 5
    await hold_write_response(dut)
    requests, clears = len(hist.requests), len(hist.clears)
    await offer(dut, write=(HIST_CLEAR, 0x8, 0xF))
    await ClockCycles(dut.clk, 2)
    await offer(dut, read=window)
    await settle(dut, 20)
    assert len(hist.requests) == requests and len(hist.clears) == clears, "access ran while B was held"
    data, _ = await collect(dut, reads=1, writes=2)
    assert data == [0], f"read {data}"
    assert not window_before_clear(hist, requests, clears), f"{hist.requests[requests:]} {hist.clears[clears:]}"
    assert await lite.read(job.DEF_ITER) == 7

    # a window read accepted with the clear's AW and W goes first, without waiting for B
    hist.counts[(3, 7)] = 5
    await hold_write_response(dut, data=9)
    requests, clears = len(hist.requests), len(hist.clears)
    await offer(dut, write=(HIST_CLEAR, 0x8, 0xF), read=window)
    await settle(dut, 20)
    assert dut.s_axil_rvalid.value == 1 and int(dut.s_axil_rdata.value) == 5
    assert len(hist.clears) == clears, "clear acted while B was held"
    data, _ = await collect(dut, reads=1, writes=2)
    assert data == [5], f"read {data}"
    assert window_before_clear(hist, requests, clears)
    assert await lite.read(window) == 0
    assert not hist.failures, hist.failures


@cocotb.test(timeout_time=6_000 * CLK_NS, timeout_unit="ns")
async def read_and_write_with_stalled_responses(dut):
    """A register read and write in one cycle return the old value while R or B is held."""
    lite = await start(dut, clear=False)
    model = Registers()
    value = 0x10
    for addr in (job.CNP_OFFSET, job.RING_HEAD + job.RING_STRIDE, job.CODE_DIM, job.CPL_BASE_LO):
        for hold in ("none", "read", "write"):
            value += 0x111
            old = model.read(addr)
            reads, writes = 1, 1
            if hold == "read":
                await hold_read_response(dut)
                reads += 1
            elif hold == "write":
                await hold_write_response(dut, addr=job.IRQ_ENABLE, data=value & 7)
                model.write(job.IRQ_ENABLE, value & 7)
                writes += 1
            await offer(dut, write=(addr, value, 0xF), read=addr)
            await settle(dut, 20)
            data, _ = await collect(dut, reads=reads, writes=writes)
            model.write(addr, value)
            assert data[-1] == old, f"{addr:#05x} with {hold} held: read {data[-1]:#x}, expected {old:#x}"
            assert await lite.read(addr) == model.read(addr), f"{addr:#05x} after the write"
    assert await lite.read(job.IRQ_ENABLE) == model.read(job.IRQ_ENABLE)


class Manager:
    """AXI4-Lite manager with independent AW, W and AR drivers, random gaps and random RREADY and BREADY.

    A monitor logs every handshake with its cycle, so the test can put the accesses in the
    order the port accepted them.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.handshakes = {"aw": [], "w": [], "ar": [], "r": [], "b": []}
        self.ready_rate = 1.0
        self.running = True

    async def _monitor(self):
        dut = self.dut
        payload = {
            "aw": lambda: int(dut.s_axil_awaddr.value),
            "w": lambda: (int(dut.s_axil_wdata.value), int(dut.s_axil_wstrb.value)),
            "ar": lambda: int(dut.s_axil_araddr.value),
            "r": lambda: int(dut.s_axil_rdata.value),
            "b": lambda: None,
        }
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            for name, log in self.handshakes.items():
                valid = getattr(dut, f"s_axil_{name}valid").value
                ready = getattr(dut, f"s_axil_{name}ready").value
                if valid == 1 and ready == 1:
                    log.append((dut._hist.cycle, payload[name]()))

    async def _responses(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.clk)
            if self.rng.random() < 0.05:
                self.ready_rate = self.rng.choice((0.0, 0.2, 0.6, 1.0))
            dut.s_axil_rready.value = int(self.rng.random() < self.ready_rate)
            dut.s_axil_bready.value = int(self.rng.random() < self.ready_rate)

    async def _drive(self, name, items, load, max_gap):
        dut = self.dut
        valid = getattr(dut, f"s_axil_{name}valid")
        ready = getattr(dut, f"s_axil_{name}ready")
        await FallingEdge(dut.clk)
        for item in items:
            for _ in range(self.rng.choice((0, 0, 1, 2, self.rng.randrange(max_gap + 1)))):
                await FallingEdge(dut.clk)
            load(item)
            valid.value = 1
            while True:
                await ReadOnly()
                taken = ready.value == 1
                await FallingEdge(dut.clk)
                if taken:
                    break
            valid.value = 0

    async def run(self, writes, reads, max_gap=12):
        dut = self.dut

        def load_aw(item):
            dut.s_axil_awaddr.value = item[0]

        def load_w(item):
            dut.s_axil_wdata.value = item[1]
            dut.s_axil_wstrb.value = item[2]

        def load_ar(item):
            dut.s_axil_araddr.value = item

        monitor = cocotb.start_soon(self._monitor())
        responses = cocotb.start_soon(self._responses())
        drivers = [
            cocotb.start_soon(self._drive("aw", writes, load_aw, max_gap)),
            cocotb.start_soon(self._drive("w", writes, load_w, max_gap)),
            cocotb.start_soon(self._drive("ar", reads, load_ar, max_gap)),
        ]
        for driver in drivers:
            await driver
        for _ in range(2000):
            if len(self.handshakes["r"]) == len(reads) and len(self.handshakes["b"]) == len(writes):
                break
            await FallingEdge(dut.clk)
        self.running = False
        await responses
        await FallingEdge(dut.clk)
        dut.s_axil_rready.value = 0
        dut.s_axil_bready.value = 0
        monitor.cancel()


def random_accesses(rng, count):
    plain = [job.CNP_OFFSET, job.DEF_ITER, job.IRQ_ENABLE, job.CODE_DIM, job.RING_HEAD + job.RING_STRIDE,
             job.CPL_BASE_LO, HIST_CTRL]
    windows = [hist_address(code, bin_index) for code in (1, 6, 11) for bin_index in (1, 17)]
    writes, reads = [], []
    for _ in range(count):
        kind = rng.random()
        if kind < 0.2:
            codes_mask = (1 << rng.choice((1, 6, 11))) | (rng.random() < 0.3) << rng.choice((1, 6, 11))
            writes.append((HIST_CLEAR, codes_mask | rng.getrandbits(16) << 16, rng.choice((0x1, 0x3, 0xF, 0x2))))
        elif kind < 0.25:
            writes.append((rng.choice(windows), rng.getrandbits(32), 0xF))
        else:
            addr = rng.choice(plain)
            data = rng.getrandbits(32)
            writes.append((addr, data, rng.randrange(16)))
    for _ in range(count):
        reads.append(rng.choice(plain + windows + windows + [HIST_CLEAR]))
    return writes, reads, windows


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def random_access_order(dut):
    """Random AR, AW and W timing with random R and B stalls, checked against accesses applied in acceptance order."""
    lite = await start(dut, clear=False)
    await lite.write(HIST_CTRL, 0)
    hist = dut._hist
    model = Registers()
    for seed in range(4):
        rng = random.Random(100 + seed)
        for code in range(16):
            for bin_index in range(HIST_BINS):
                hist.counts[(code, bin_index)] = rng.randrange(1, 1 << 32)
        counts = dict(hist.counts)
        writes, reads, windows = random_accesses(rng, 150)

        manager = Manager(dut, rng)
        await manager.run(writes, reads, max_gap=4 + 8 * seed)
        log = manager.handshakes
        assert len(log["r"]) == len(reads) and len(log["b"]) == len(writes), (
            f"seed {seed}: {len(log['r'])} of {len(reads)} R, {len(log['b'])} of {len(writes)} B")
        assert [addr for _, addr in log["aw"]] == [addr for addr, _, _ in writes]
        assert [addr for _, addr in log["ar"]] == reads

        # a write is accepted with the later of AW and W, and a read in that cycle goes first
        order = [(max(aw[0], w[0]), 1, index, writes[index]) for index, (aw, w) in enumerate(zip(log["aw"], log["w"]))]
        order += [(cycle, 0, index, addr) for index, (cycle, addr) in enumerate(log["ar"])]
        expected = []
        for _, is_write, _, access in sorted(order):
            if is_write:
                addr, data, strobe = access
                if addr == HIST_CLEAR:
                    mask = data & sum(0xFF << 8 * lane for lane in range(2) if strobe >> lane & 1)
                    for code, bin_index in counts:
                        if mask >> code & 1:
                            counts[(code, bin_index)] = 0
                elif addr not in windows:
                    model.write(addr, data, strobe)
            else:
                if access in windows:
                    # READ_CLEAR is the one left by the writes accepted before the read
                    code, bin_index = (access - HIST_BASE) // HIST_CODE_STRIDE, (access % HIST_CODE_STRIDE) // 4
                    expected.append(counts[(code, bin_index)])
                    if model.read(HIST_CTRL) >> 3 & 1:
                        counts[(code, bin_index)] = 0
                else:
                    expected.append(model.read(access))
        got = [data for _, data in log["r"]]
        for index, (value, reference) in enumerate(zip(got, expected)):
            assert value == reference, (
                f"seed {seed}, read {index} of {reads[index]:#05x} accepted at cycle {log['ar'][index][0]}: "
                f"{value:#x}, expected {reference:#x}")
        assert hist.counts == counts, f"seed {seed}: counters differ from the reference after the run"
    assert not hist.failures, hist.failures


def with_k0(code, k0):
    return codes.Code(code.z, code.nb, code.mb, code.entries, punct=code.punct, shorten=code.shorten, k0=k0,
                      name=code.name, count=code.count, kind=code.kind, offset=code.offset)


def random_k0(rng, buf_len):
    """One k0: a multiple of 6, any value, or one at the ends of the buffer."""
    choice = rng.random()
    if choice < 0.4:
        return 6 * rng.randrange(buf_len // 6)
    if choice < 0.8:
        return rng.randrange(buf_len)
    return rng.choice([0, 1, 5, 6, 7, buf_len - 1, 6 * ((buf_len - 1) // 6), buf_len - 6])


class CommitTimer:
    """Lengths of the commit runs, from commit_busy of the code table."""

    def __init__(self, dut):
        self.runs = []
        self._busy = dut.u_code.commit_busy
        self._clk = dut.clk
        cocotb.start_soon(self._watch())

    async def _watch(self):
        length = 0
        while True:
            await RisingEdge(self._clk)
            await ReadOnly()
            if self._busy.value == 1:
                length += 1
            elif length:
                self.runs.append(length)
                length = 0


async def recommit_k0(lite, dut, slot, k0):
    """Invalidate the code in slot, give it new k0 values and commit it again."""
    await lite.write(job.CODE_SEL, slot)
    await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    await lite.write(job.CODE_K0_01, k0[0] | k0[1] << 16)
    await lite.write(job.CODE_K0_23, k0[2] | k0[3] << 16)
    return await commit(lite, dut, aligned=True)


@cocotb.test(timeout_time=1_500_000 * CLK_NS, timeout_unit="ns")
async def commit_rv_alignment(dut):
    """k0 mod 6 and k0 div 6 of every RV over random k0 values on several codes, ALIGNED and the commit time."""
    lite = await start(dut)
    timer = CommitTimer(dut)
    rng = random.Random(0x6A11)
    names = ["n192_r12", "n288_r23", "n384_r13", "n384_r56", "t_n384_r56_w3", "w3_mixed_rw12", "t_n384_z64"]
    checked = {"aligned": 0, "unaligned": 0, "refused": 0}
    for slot, name in enumerate(names):
        code = codes.load(name)
        await program(lite, slot, code)
        status = await commit(lite, dut)
        assert status & 1, f"{name}: refused"

        for trial in range(12):
            k0 = tuple(random_k0(rng, code.buf_len) for _ in range(4))
            if trial == 11:
                # a k0 past the buffer refuses the code with RATE_MATCH, whatever the others are
                k0 = (0, 6, 12, 6 * (code.buf_len // 6 + 1))
            status = await recommit_k0(lite, dut, slot, k0)
            expected = with_k0(code, k0)
            valid = expected.check() == codes.ACCEPTED
            assert status & 1 == int(valid), f"{name} k0 {k0}: VALID {status & 1}"
            aligned_bits = sum(1 << rv for rv in range(4) if valid and k0[rv] % 6 == 0)
            seen = status >> STATUS_ALIGNED_SHIFT & 0xF
            assert seen == aligned_bits, f"{name} k0 {k0}: ALIGNED {seen:#x}, expected {aligned_bits:#x}"
            assert status >> 12 == 0, f"{name} k0 {k0}: CODE_STATUS {status:#x} sets bits above ALIGNED"

            bus = code_bus(dut, slot)
            assert bus["k0_aligned"] == aligned_bits, f"{name} k0 {k0}: codes.k0_aligned {bus['k0_aligned']:#x}"
            if not valid:
                checked["refused"] += 1
                continue
            assert bus["k0_sym"] == [value // 6 for value in k0], f"{name} k0 {k0}: codes.k0_sym {bus['k0_sym']}"
            for field, value in expected_bus(expected).items():
                assert bus[field] == value, f"{name} k0 {k0}: codes.{field} = {bus[field]}, model {value}"
            for rv in range(4):
                checked["aligned" if k0[rv] % 6 == 0 else "unaligned"] += 1

        # INVALIDATE clears ALIGNED along with VALID
        await lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        status = await status_and_align(lite)
        assert status & 1 == 0 and status >> STATUS_ALIGNED_SHIFT & 0xF == 0, f"{name}: {status:#x} after INVALIDATE"
        assert code_bus(dut, slot)["k0_aligned"] == 0

    assert checked["aligned"] >= 50 and checked["unaligned"] >= 50 and checked["refused"] >= len(names), checked
    assert timer.runs, "no commit seen on commit_busy"
    assert max(timer.runs) <= COMMIT_CYCLE_LIMIT, f"longest commit {max(timer.runs)} cycles"
    dut._log.info(f"RVs checked {checked}, commits of {min(timer.runs)} to {max(timer.runs)} cycles")


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def aligned_status_and_id(dut):
    """ALIGNED after reset, on a refused commit, on the catalogue's k0 values, and ID minor version 4."""
    lite = await start(dut)
    assert await lite.read(job.ID) == ID_VALUE
    assert job.ID_VALUE == ID_VALUE, f"the model gives ID {job.ID_VALUE:#x}"
    for slot in range(job.CODES):
        await lite.write(job.CODE_SEL, slot)
        assert await status_and_align(lite) == 0, f"code {slot}: CODE_STATUS and CODE_ALIGN after reset"
        assert code_bus(dut, slot)["k0_aligned"] == 0

    # n288_r23 has k0 of 0, 401, 790 and 1191, so only RV 0 starts on a symbol
    for slot, name in enumerate(["n288_r23", "n192_r12", "bad_rate_match_k0"]):
        code = codes.load(name)
        await program(lite, slot, code)
        status = await commit(lite, dut, aligned=True)
        model = job.Registers()
        model.table.load(slot, code)
        model.write(job.CODE_SEL, slot)
        expected_status = model.read(job.CODE_STATUS) | model.read(job.CODE_ALIGN) << STATUS_ALIGNED_SHIFT
        assert status == expected_status, f"{name}: CODE_STATUS and CODE_ALIGN {status:#x}"
        expected = sum(1 << rv for rv in range(4) if code.k0[rv] % 6 == 0) if code.check() == 0 else 0
        assert status >> STATUS_ALIGNED_SHIFT & 0xF == expected, f"{name}: ALIGNED of {status:#x}"
    assert code_bus(dut, 0)["k0_aligned"] == 0b0001
    assert code_bus(dut, 1)["k0_aligned"] == 0b1111
    assert code_bus(dut, 2)["k0_aligned"] == 0


REGS_TESTS = [
    "reset_values_and_access", "byte_strobes", "ring_base_locked_while_enabled", "hardware_inputs",
    "w1c_against_hardware_set", "read_and_write_in_one_cycle", "commit_every_code",
    "commit_refused_and_invalidate", "commit_while_commit_runs", "entry_ports", "interrupt_coalescing",
    "access_right_after_reset", "abort_command", "hist_registers", "hist_window_reads", "hist_read_ordering",
    "write_behind_stalled_read", "read_behind_stalled_write", "read_and_write_with_stalled_responses",
    "random_access_order", "weight3_commit_and_links", "weight3_refusals", "weight3_entry_windows",
    "weight3_code_count", "weight3_writes_during_link_walk", "code_cnp_register", "code_cnp_lock",
    "check_node_refusals", "check_node_busy_first", "invalidate_during_commit", "commit_rv_alignment",
    "aligned_status_and_id",
]


@pytest.mark.unit
def test_kl_regs():
    run(testcase=REGS_TESTS)


@pytest.mark.unit
def test_kl_regs_cpl_size():
    run(testcase="cpl_size_access", name="cpl_size")


@pytest.mark.unit
def test_kl_regs_verilator():
    run(sim="verilator", name="verilator", testcase=REGS_TESTS)


HEADER_PROBE = r"""
#include <stdio.h>
#include <string.h>
#include "klatovy_ldpc_regs.h"

int main(void) {
  kl_desc_t desc;
  kl_cpl_t cpl;
  memset(&desc, 0, sizeof desc);
  desc.word0 = (0x1234u << KL_DESC_TAG_SHIFT) | (KL_OP_ENCODE << KL_DESC_OP_SHIFT) | (9u << KL_DESC_CODE_SHIFT) |
               (2u << KL_DESC_RV_SHIFT) | (17u << KL_DESC_SLOT_SHIFT) | KL_DESC_COMBINE;
  desc.word1 = (7u << KL_DESC_ITER_SHIFT) | (4000u << KL_DESC_E_SHIFT);
  desc.in_addr = 0x1122334455667788ull;
  desc.out_addr = 0x99AABBCCDDEEFF00ull;
  const unsigned char *bytes = (const unsigned char *)&desc;
  printf("desc");
  for (unsigned i = 0; i < sizeof desc; i++) printf(" %u", bytes[i]);
  printf("\n");
  memset(&cpl, 0, sizeof cpl);
  cpl.word0 = (0xBEEFu << KL_CPL_TAG_SHIFT) | (3u << KL_CPL_RING_SHIFT) | KL_CPL_COMBINED |
              (KL_ST_FLUSHED << KL_CPL_STATUS_SHIFT);
  cpl.word1 = (513u << KL_CPL_INDEX_SHIFT) | (29u << KL_CPL_ITERS_SHIFT);
  cpl.word2 = 700u << KL_CPL_WEIGHT_SHIFT;
  cpl.word3 = KL_CPL_PHASE;
  bytes = (const unsigned char *)&cpl;
  printf("cpl");
  for (unsigned i = 0; i < sizeof cpl; i++) printf(" %u", bytes[i]);
  printf("\n");
  printf("regs %u %u %u %u %u %u %u %u %u %u %u %u\n", KL_ID, KL_IRQ_COALESCE, KL_SLOT_VALID, KL_CODE_STATUS,
         KL_CODE_ENTRY(47), KL_RING_BASE_LO(3), KL_RING_TAIL(2), KL_RING_CTRL(1), KL_CPL_BASE_LO, KL_CPL_HEAD,
         KL_CPL_CTRL, KL_ID_VALUE);
  printf("entry %u\n", KL_ENTRY(11, 23, 63, 62));
  printf("reasons %u %u %u\n", KL_REASON_DIMENSIONS, KL_REASON_RATE_MATCH, KL_REASON_BUSY);
  printf("hist %u %u %u %u %u %u\n", KL_HIST_CTRL, KL_HIST_CLEAR, KL_HIST(0, 0), KL_HIST(15, 31), KL_HIST(3, 7),
         KL_STATUS_IDLE | KL_STATUS_HIST_BUSY);
  printf("hist_ctrl %u %u\n", KL_HIST_CTRL_ENABLE | (KL_HIST_FILTER_COMBINED << KL_HIST_CTRL_FILTER_SHIFT) |
         KL_HIST_CTRL_READ_CLEAR, KL_HIST_CLEAR_CODE(15) | KL_HIST_CLEAR_CODE(0));
  printf("resets %u %u\n", KL_DEF_ITER_RESET, KL_CNP_OFFSET_RESET);
  printf("cnp %u %u %u %u %u\n", KL_CODE_CNP, KL_CODE_CNP_KIND | KL_CODE_CNP_OFFSET_EN | KL_CODE_CNP_OFFSET_MASK,
         (KL_CODE_CNP_KIND_TEMS * KL_CODE_CNP_KIND) | KL_CODE_CNP_OFFSET_EN | (200u << KL_CODE_CNP_OFFSET_SHIFT),
         KL_CODE_CNP_KIND_EMS, KL_REASON_CHECK_NODE);
  printf("costs %u %u %u %u %u %u\n", KL_OP_COSTS, KL_MAX_COST_E, KL_COST_SYM_BYTES,
         KL_CODE_ALIGN, KL_CODE_ALIGN_MASK, KL_CODE_ALIGN_RV(3));
  return 0;
}
"""


@pytest.mark.unit
def test_register_header(tmp_path):
    """The C header agrees with the register map, descriptor and record of the model."""
    import shutil
    import subprocess

    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler for the header check"
    source = tmp_path / "probe.c"
    source.write_text(HEADER_PROBE)
    binary = tmp_path / "probe"
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", str(REPO / "sw"), str(source), "-o",
                    str(binary)], check=True)
    lines = dict(line.split(" ", 1) for line in subprocess.run(
        [str(binary)], check=True, capture_output=True, text=True).stdout.splitlines())

    desc = job.Descriptor(tag=0x1234, op=job.ENCODE, code=9, rv=2, slot=17, combine=1, iter_limit=7, e_bits=4000,
                          in_addr=0x1122334455667788, out_addr=0x99AABBCCDDEEFF00)
    assert bytes(int(b) for b in lines["desc"].split()) == desc.pack()
    record = job.Completion(tag=0xBEEF, ring=3, status=job.FLUSHED, index=513, combined=1, iterations=29,
                            weight=700, phase=1)
    assert bytes(int(b) for b in lines["cpl"].split()) == record.pack()
    assert [int(v) for v in lines["regs"].split()] == [
        job.ID, job.IRQ_COALESCE, job.SLOT_VALID, job.CODE_STATUS, job.CODE_ENTRY + 4 * 47,
        job.RING_BASE_LO + 3 * job.RING_STRIDE, job.RING_TAIL + 2 * job.RING_STRIDE,
        job.RING_CTRL + job.RING_STRIDE, job.CPL_BASE_LO, job.CPL_HEAD, job.CPL_CTRL, job.ID_VALUE,
    ]
    assert int(lines["entry"]) == job.code_register_values(
        codes.Code(16, 2, 1, [(11, 23, 63, 62)] + [(0, 0, 0, 1)] * 3))[4][0]
    assert [int(v) for v in lines["reasons"].split()] == [codes.DIMENSIONS, codes.RATE_MATCH, codes.BUSY]
    assert [int(v) for v in lines["hist"].split()] == [
        HIST_CTRL, HIST_CLEAR, HIST_BASE, HIST_BASE + 15 * HIST_CODE_STRIDE + 4 * 31,
        HIST_BASE + 3 * HIST_CODE_STRIDE + 4 * 7, 1 | STATUS_HIST_BUSY,
    ]
    # HIST_CTRL: [0] ENABLE, [2:1] FILTER with 2 for combined decodes, [3] READ_CLEAR
    assert [int(v) for v in lines["hist_ctrl"].split()] == [0b1101, 0x8001]
    assert [int(v) for v in lines["resets"].split()] == [job.DEF_ITER_RESET, job.CNP_OFFSET_RESET]
    tems = codes.Code(16, 2, 1, [(0, 0, 0, 1)] * 4, kind=codes.TEMS, offset=200)
    assert [int(v) for v in lines["cnp"].split()] == [
        job.CODE_CNP, job.Registers.CODE_MASKS[job.CODE_CNP], tems.cnp, 0, codes.CHECK_NODE,
    ]
    # OP 2 takes E in symbols of 64 cost bytes, and CODE_ALIGN holds a bit per RV
    assert [int(v) for v in lines["costs"].split()] == [
        job.COSTS, ratematch.MAX_COST_E, ratematch.COST_BYTES, job.CODE_ALIGN, 0xF, 0b1000,
    ]
