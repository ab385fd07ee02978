# Testbench of kl_ratematch: receive, HARQ and context writes, and the transmit path
import os
import random
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

import kl_sim
from klmodel import code as codes
from klmodel import harq, ratematch
from unit.kl_structs import pack_code as pack_full_code, pack_table

CLK_NS = 10
LANES = 16
BEAT = 16
JOB_BITS = 3
CODE_SLOTS = 16
NAMES = ["n192_r12", "n288_r23", "n384_r13", "n384_r56"]

ST_OK = 0
ST_READ_ERR = 5
ST_WRITE_ERR = 6
ST_ABORTED = 7

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_ratematch"
SOURCES = ["rtl/kl_ratematch.f"]


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


class Fields:
    """MSB-first packing of a packed struct."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


LOAD_REQ = Fields(("job", 3), ("code", 4), ("rv", 2), ("slot", 5), ("combine", 1), ("costs", 1), ("ctx", 2),
                  ("in_addr", 64), ("e_bits", 14))
LOAD_RSP = Fields(("job", 3), ("ctx", 2), ("status", 4), ("combined", 1), ("added", 1))
DMA_REQ = Fields(("addr", 64), ("len", 17), ("job", 3))
RDATA = Fields(("data", 128), ("count", 5), ("last", 1), ("err", 1), ("job", 3))
WDATA = Fields(("data", 128), ("last", 1))
WRSP = Fields(("job", 3), ("err", 1))
CW_HDR = Fields(("job", 3), ("code", 4), ("rv", 2), ("out_addr", 64), ("e_bits", 14), ("err", 1))
ENC_RSP = Fields(("job", 3), ("status", 4))
CTX_WR = Fields(("ctx", 2), ("col", 5), ("word", 2), ("llr", 768))
CTX_START = Fields(("valid", 1), ("ctx", 2), ("costs", 1))


def pack_code(code):
    """The code fields that rate matching reads, with the decoder's and encoder's left at 0."""
    return pack_full_code(code, row_weight=0, weight=0, closing=0)


def variant(name, punct, shorten, k0):
    """A code of the test set with other puncturing and shortening, so L is not a multiple of 16."""
    base = codes.load(name)
    return codes.Code(base.z, base.nb, base.mb, base.entries, punct=punct, shorten=shorten, k0=k0,
                      name=f"{name}_p{punct}_s{shorten}")


def code_set():
    table = [codes.load(name) for name in NAMES]
    table.append(variant("n192_r12", 1, 2, (0, 301, 611, 1133)))
    table.append(variant("n384_r56", 5, 7, (7, 500, 1001, 2227)))
    return table


def unpack_ctx(value):
    fields = CTX_WR.unpack(value)
    llr = np.zeros((LANES, 6), dtype=np.int64)
    bits = fields["llr"]
    for lane in range(LANES):
        for index in range(6):
            byte = (bits >> (8 * (6 * lane + index))) & 0xFF
            llr[lane, index] = byte - 256 if byte >= 128 else byte
    return fields["ctx"], fields["col"], fields["word"], llr


class Bench:
    def __init__(self, dut, rng, table):
        self.dut = dut
        self.rng = rng
        self.table = table
        self.memory = {}
        self.read_errors = {}
        self.aborted = set()
        self.dma_latency = 20
        self.stall = 0.2
        self.harq = harq.Harq()
        self.ctx_writes = []
        self.responses = deque()
        self.failures = []
        self.cycle = 0
        self.load_cycles = []
        self.starts = []
        # Inputs are written at once and not at the end of the time step, because on
        # Verilator the first evaluation would otherwise see their random start values.
        dut.rst_n.value = Immediate(1)
        dut.clk.value = Immediate(0)
        dut.codes.value = Immediate(pack_table([pack_code(code) for code in table]))
        for name in ("load_req_valid", "load_rsp_ready", "llr_rd_req_ready", "llr_rd_data_valid", "cw_hdr_valid",
                     "cw_data_valid", "enc_wr_req_ready", "enc_wr_data_ready", "enc_wr_rsp_valid", "enc_rsp_ready",
                     "slot_inv", "abort", "load_req", "llr_rd_data", "cw_hdr", "cw_data", "enc_wr_rsp",
                     "cost_wr_ready", "cost_wr_idle"):
            getattr(dut, name).value = Immediate(0)

    async def start(self):
        # reset falls at 1 ns, before the first clock edge, and clears the random start state
        await Timer(1, "ns")
        self.dut.rst_n.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(self.dut.clk, CLK_NS, unit="ns").start(start_high=False))
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)
        cocotb.start_soon(self.count())
        cocotb.start_soon(self.llr_dma())
        cocotb.start_soon(self.watch_context())
        cocotb.start_soon(self.take_responses())

    async def count(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    def check(self, condition, message):
        if not condition:
            self.failures.append(message)

    def report(self):
        assert not self.failures, f"{len(self.failures)} problems:\n  " + "\n  ".join(self.failures[:12])

    # LLR reads: the DMA's request and beat handshakes with its error and abort behaviour
    async def llr_dma(self):
        dut = self.dut
        requests = deque()
        cocotb.start_soon(self.llr_stream(requests))
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() >= self.stall)
            dut.llr_rd_req_ready.value = ready
            if ready and int(dut.llr_rd_req_valid.value):
                request = DMA_REQ.unpack(int(dut.llr_rd_req.value))
                requests.append((self.cycle + self.dma_latency, request))

    async def llr_stream(self, requests):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not requests or requests[0][0] > self.cycle:
                continue
            _, request = requests.popleft()
            addr, length, job = request["addr"], request["len"], request["job"]
            data = self.memory[addr]
            assert len(data) == length, f"read of {length} bytes at {addr:#x}, {len(data)} stored"
            total = (length + BEAT - 1) // BEAT
            error_beat = self.read_errors.get(addr)
            beat = 0
            while True:
                stop = job in self.aborted or (error_beat is not None and beat == error_beat)
                if stop:
                    value = RDATA.pack(last=1, err=1, job=job)
                else:
                    chunk = data[BEAT * beat : BEAT * beat + BEAT]
                    value = RDATA.pack(data=int.from_bytes(chunk.ljust(BEAT, b"\0"), "little"), count=len(chunk),
                                       last=int(beat == total - 1), job=job)
                while self.rng.random() < self.stall:
                    dut.llr_rd_data_valid.value = 0
                    await FallingEdge(dut.clk)
                dut.llr_rd_data.value = value
                dut.llr_rd_data_valid.value = 1
                while not int(dut.llr_rd_data_ready.value):
                    await FallingEdge(dut.clk)
                await FallingEdge(dut.clk)
                dut.llr_rd_data_valid.value = 0
                beat += 1
                if stop or beat == total:
                    break
            self.aborted.discard(job)

    async def watch_context(self):
        while True:
            await FallingEdge(self.dut.clk)
            start = CTX_START.unpack(int(self.dut.ctx_start.value))
            if start["valid"]:
                self.starts.append((start["ctx"], start["costs"], self.cycle))
            if int(self.dut.ctx_wr_valid.value):
                write = unpack_ctx(int(self.dut.ctx_wr.value))
                self.check(any(ctx == write[0] and not costs for ctx, costs, _ in self.starts),
                           f"cycle {self.cycle}: LLR write to context {write[0]} before its context start")
                self.ctx_writes.append(write)

    def take_starts(self, ctx):
        """The context starts of ctx since the last response of a load into it."""
        mine = [start for start in self.starts if start[0] == ctx]
        self.starts = [start for start in self.starts if start[0] != ctx]
        return mine

    async def take_responses(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() >= self.stall)
            dut.load_rsp_ready.value = ready
            if ready and int(dut.load_rsp_valid.value):
                rsp = LOAD_RSP.unpack(int(dut.load_rsp.value))
                rsp["starts"] = self.take_starts(rsp["ctx"])
                self.responses.append((rsp, self.ctx_writes, self.cycle))
                self.ctx_writes = []

    async def send_load(self, **fields):
        dut = self.dut
        dut.load_req.value = LOAD_REQ.pack(**fields)
        dut.load_req_valid.value = 1
        while not int(dut.load_req_ready.value):
            await FallingEdge(dut.clk)
        start = self.cycle
        await FallingEdge(dut.clk)
        dut.load_req_valid.value = 0
        return start

    async def response(self, limit=20000):
        for _ in range(limit):
            if self.responses:
                return self.responses.popleft()
            await FallingEdge(self.dut.clk)
        raise AssertionError("no load response")

    def check_job(self, job, rsp, writes, status, combined, added=0):
        code = self.table[job["code"]]
        where = f"job {job['job']} ({code.name} rv {job['rv']} E {job['e_bits']} slot {job['slot']})"
        self.check(rsp["job"] == job["job"], f"{where}: response for job {rsp['job']}")
        self.check(rsp["ctx"] == job["ctx"], f"{where}: response for context {rsp['ctx']}")
        self.check(rsp["status"] == status, f"{where}: status {rsp['status']}, expected {status}")
        self.check(rsp["combined"] == combined, f"{where}: combined {rsp['combined']}, expected {combined}")
        self.check(rsp["added"] == added, f"{where}: added {rsp['added']}, expected {added}")
        if writes:
            kinds = [costs for _, costs, _ in rsp["starts"]]
            self.check(kinds == [0], f"{where}: context starts of kind {kinds}, expected one bit-LLR start")
        if status != ST_OK:
            return
        soft = ratematch.to_soft(code, self.harq.values[job["slot"], : code.buf_len]).reshape(-1, LANES, 6)
        groups = code.n // LANES
        self.check(len(writes) == groups, f"{where}: {len(writes)} context writes, expected {groups}")
        seen = set()
        for ctx, col, word, llr in writes:
            group = col * (code.z // LANES) + word
            self.check(ctx == job["ctx"], f"{where}: context write to context {ctx}")
            self.check(group < groups and group not in seen, f"{where}: context write to column {col} word {word}")
            seen.add(group)
            if group < groups and not np.array_equal(llr, soft[group]):
                lane = int(np.flatnonzero((llr != soft[group]).any(axis=1))[0])
                self.check(False, f"{where}: column {col} word {word} lane {lane}: {llr[lane].tolist()}, "
                                  f"expected {soft[group][lane].tolist()}")

    async def run_load(self, job, outcome="ok", wait=True):
        """Send one load and, with wait, check its response against the model."""
        code = self.table[job["code"]]
        data = self.memory[job["in_addr"]]
        await self.send_load(**job)
        if not wait:
            return
        return await self.finish_load(job, code, data, outcome)

    async def finish_load(self, job, code, data, outcome):
        """Check the response against the model and return it."""
        rsp, writes, _ = await self.response()
        added = int(bool(job["combine"] and self.harq.valid[job["slot"]]))
        if outcome == "ok":
            staging = ratematch.rx(code, job["rv"], data)
            self.harq.store(job["slot"], staging, job["combine"])
            self.check_job(job, rsp, writes, ST_OK, 1, added)
        elif outcome == "late_abort":
            staging = ratematch.rx(code, job["rv"], data)
            self.harq.store(job["slot"], staging, job["combine"])
            self.check_job(job, rsp, writes, ST_ABORTED, 1, added)
        else:
            self.harq.release(job["slot"], job["combine"])
            status = ST_READ_ERR if outcome == "read_err" else ST_ABORTED
            self.check_job(job, rsp, writes, status, 0)
            self.check(not writes, f"job {job['job']}: {len(writes)} context writes after a failed fetch")
        mask = int(self.dut.slot_valid.value)
        self.check(mask == self.harq.valid_mask(), f"slot_valid {mask:#x}, expected {self.harq.valid_mask():#x}")
        return rsp

    def llrs(self, address, e_bits, low=-32, high=31):
        values = [self.rng.randrange(low, high + 1) for _ in range(e_bits)]
        data = bytes((value & 0x3F) | (self.rng.randrange(4) << 6) for value in values)
        self.memory[address] = data
        return data


def make_job(bench, number, code_index, rv, slot, combine, ctx, e_bits, **llr_range):
    address = 0x1000_0000 + 0x10000 * number + bench.rng.randrange(64)
    bench.llrs(address, e_bits, **llr_range)
    return {"job": number % 8, "code": code_index, "rv": rv, "slot": slot, "combine": combine, "ctx": ctx,
            "in_addr": address, "e_bits": e_bits}


@cocotb.test(timeout_time=3_000_000 * CLK_NS, timeout_unit="ns")
async def receive_codes(dut):
    """NEW and COMBINE on every code and redundancy version, E below, at and above L."""
    rng = random.Random(seed())
    table = code_set()
    bench = Bench(dut, rng, table)
    await bench.start()
    number = 0
    for code_index, code in enumerate(table):
        slot = code_index
        lengths = [rng.randrange(1, code.buf_len // 2), code.buf_len, rng.randrange(code.buf_len + 1, 9217), 9216]
        for rv in range(4):
            e_bits = lengths[rv]
            job = make_job(bench, number, code_index, rv, slot, int(rv > 0), number % 3, e_bits)
            await bench.run_load(job)
            number += 1
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def back_to_back(dut):
    """Loads queued one after another overlap, and a 1,152-byte load takes under 650 cycles."""
    rng = random.Random(seed() + 1)
    table = code_set()
    bench = Bench(dut, rng, table)
    bench.stall = 0.0
    bench.dma_latency = 200
    await bench.start()
    jobs = []
    for number in range(8):
        code_index = 2 if number < 6 else number % 4
        jobs.append(make_job(bench, number, code_index, number % 4, 8 + number % 3, number % 2, number % 3, 1152))

    async def feed():
        for job in jobs:
            await bench.send_load(**job)

    cocotb.start_soon(feed())
    times = []
    for job in jobs:
        code = table[job["code"]]
        await bench.finish_load(job, code, bench.memory[job["in_addr"]], "ok")
        times.append(bench.cycle)
    spacing = [later - earlier for earlier, later in zip(times, times[1:6])]
    dut._log.info("cycles between load responses on %s: %s", table[2].name, spacing)
    bench.check(max(spacing) < 650, f"loads of 1,152 LLRs {spacing} cycles apart")
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def saturation(dut):
    """Repetition inside one load and COMBINE over loads saturate at +-127 and never wrap."""
    rng = random.Random(seed() + 2)
    table = code_set()
    bench = Bench(dut, rng, table)
    await bench.start()
    number = 0
    for code_index in (0, 4):
        slot = 20 + code_index
        for step in range(6):
            low, high = (25, 31) if step % 2 == 0 else (-32, -20)
            if step >= 4:
                low, high = -32, 31
            job = make_job(bench, number, code_index, step % 4, slot, int(step > 0), 1, 9216, low=low, high=high)
            await bench.run_load(job)
            number += 1
    values = bench.harq.values[20][: table[0].buf_len]
    bench.check(np.abs(values).max() == 127, "the saturation case never reached 127")
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def slot_states(dut):
    """COMBINE on an invalid slot acts as NEW, SLOT_INVALIDATE clears, NEW overwrites."""
    rng = random.Random(seed() + 3)
    table = code_set()
    bench = Bench(dut, rng, table)
    await bench.start()
    plan = [
        (5, 1),  # COMBINE on a slot never written: NEW
        (5, 1),  # real COMBINE
        (5, 0),  # NEW over a valid slot
        (5, 1),
        (6, 1),  # other slot, invalid: NEW
    ]
    number = 0
    for slot, combine in plan:
        job = make_job(bench, number, 1, number % 4, slot, combine, number % 3, rng.randrange(200, 3000))
        await bench.run_load(job)
        number += 1
    for slot in (5, 31):
        dut.slot_inv.value = (1 << 5) | slot
        await FallingEdge(dut.clk)
        dut.slot_inv.value = 0
        bench.harq.invalidate(slot)
        await FallingEdge(dut.clk)
        mask = int(dut.slot_valid.value)
        bench.check(mask == bench.harq.valid_mask(), f"slot_valid {mask:#x} after invalidating {slot}")
    job = make_job(bench, number, 1, 2, 5, 1, 0, 2500)
    await bench.run_load(job)
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def read_errors(dut):
    """A read error leaves the slot as it was, except that a NEW clears its valid bit."""
    rng = random.Random(seed() + 4)
    table = code_set()
    bench = Bench(dut, rng, table)
    await bench.start()
    number = 0

    async def load(slot, combine, outcome, error_beat=None, code_index=3):
        nonlocal number
        job = make_job(bench, number, code_index, number % 4, slot, combine, number % 3, rng.randrange(500, 4000))
        if error_beat is not None:
            bench.read_errors[job["in_addr"]] = error_beat
        await bench.run_load(job, outcome)
        number += 1

    await load(3, 0, "ok")
    await load(3, 1, "read_err", error_beat=7)  # COMBINE: slot untouched and still valid
    await load(3, 1, "ok")  # combines on the untouched contents
    await load(3, 0, "read_err", error_beat=0)  # NEW: valid bit cleared
    await load(3, 1, "ok")  # acts as NEW
    await load(4, 0, "read_err", error_beat=3)  # NEW on an invalid slot
    await load(4, 1, "ok")
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def abort(dut):
    """Abort during the fetch leaves the slot alone, abort once combining began lets it finish."""
    rng = random.Random(seed() + 5)
    table = code_set()
    bench = Bench(dut, rng, table)
    bench.dma_latency = 100
    await bench.start()
    number = 0

    async def pulse(job_id):
        dut.abort.value = (1 << JOB_BITS) | job_id
        await FallingEdge(dut.clk)
        dut.abort.value = 0

    await bench.run_load(make_job(bench, number, 2, 0, 7, 0, 0, 2000))
    number += 1

    # during the fetch of a COMBINE, with the DMA ending the stream
    job = make_job(bench, number, 2, 1, 7, 1, 1, 6000)
    await bench.run_load(job, wait=False)
    for _ in range(150):
        await FallingEdge(dut.clk)
    bench.aborted.add(job["job"])
    await pulse(job["job"])
    await bench.finish_load(job, table[2], bench.memory[job["in_addr"]], "abort")
    number += 1

    # before the DMA took the request: the whole stream still arrives
    job = make_job(bench, number, 2, 2, 7, 0, 2, 3000)
    dut.llr_rd_req_ready.value = 0
    bench.stall = 1.0
    await bench.run_load(job, wait=False)
    await pulse(job["job"])
    bench.stall = 0.2
    await bench.finish_load(job, table[2], bench.memory[job["in_addr"]], "abort")
    number += 1

    # after combining began
    job = make_job(bench, number, 2, 3, 7, 1, 0, 4000)
    await bench.run_load(job, wait=False)
    for _ in range(20000):
        await FallingEdge(dut.clk)
        if int(dut.u_softbuf.state_q.value) == 2:
            break
    await pulse(job["job"])
    await bench.finish_load(job, table[2], bench.memory[job["in_addr"]], "late_abort")
    number += 1

    # a later job on the slot sees what the model expects
    await bench.run_load(make_job(bench, number, 2, 0, 7, 1, 1, 2500))
    bench.report()


async def watch_slot_reads(dut, reads):
    """Record the address of every read of the soft buffer's slot RAM."""
    ram = dut.u_softbuf.u_slots
    while True:
        await FallingEdge(dut.clk)
        if int(ram.en.value) and not int(ram.we.value):
            reads.append(int(ram.addr.value))


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def last_slot_end(dut):
    """N = 384 without puncturing or shortening fills slot 31 up to the last word of the soft buffer."""
    rng = random.Random(seed() + 8)
    table = code_set() + [variant("n384_r13", 0, 0, (0, 577, 1151, 1730))]
    bench = Bench(dut, rng, table)
    await bench.start()
    slot_words = 384 // LANES
    first_word = 31 * slot_words
    reads = []
    cocotb.start_soon(watch_slot_reads(dut, reads))
    code_index = len(table) - 1
    for number, (rv, combine, e_bits) in enumerate([(0, 0, 2304), (1, 1, 3001), (3, 1, 1000)]):
        await bench.run_load(make_job(bench, number, code_index, rv, 31, combine, number % 3, e_bits))
    last_word = first_word + slot_words - 1
    bench.check(bool(reads), "no soft buffer reads seen")
    if reads:
        bench.check(min(reads) >= first_word, f"slot 31 read at word {min(reads)}, below its first word {first_word}")
        bench.check(max(reads) == last_word, f"last soft buffer word read is {max(reads)}, expected {last_word}")
    bench.report()

@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def combine_after_reset(dut):
    """Right after reset, a COMBINE of a longer buffer adds onto zeros past the end of a shorter NEW."""
    rng = random.Random(seed() + 9)
    table = code_set()
    bench = Bench(dut, rng, table)
    await bench.start()

    # n288_r23 then n384_r56, and the two variants whose L is not a multiple of 16
    plan = [(1, 0, 7), (3, 1, 7), (4, 0, 12), (5, 1, 12), (1, 0, 31), (5, 1, 31)]
    for number, (code_index, combine, slot) in enumerate(plan):
        code = table[code_index]
        job = make_job(bench, number, code_index, number % 4, slot, combine, number % 3, code.buf_len)
        await bench.run_load(job)
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def new_keeps_tail(dut):
    """A short NEW leaves the rest of its slot as earlier jobs wrote it, which a longer COMBINE then adds onto."""
    rng = random.Random(seed() + 10)
    table = code_set()
    bench = Bench(dut, rng, table)
    await bench.start()

    plan = [(3, 0), (1, 0), (3, 1), (5, 0), (4, 0), (5, 1)]
    for number, (code_index, combine) in enumerate(plan):
        code = table[code_index]
        job = make_job(bench, number, code_index, number % 4, 9, combine, number % 3, code.buf_len, low=10, high=31)
        await bench.run_load(job)
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def load_kind(dut):
    """added is 1 only for a COMBINE onto a valid slot, also after a failed NEW, SLOT_INVALIDATE or an abort."""
    rng = random.Random(seed() + 11)
    table = code_set()
    bench = Bench(dut, rng, table)
    bench.dma_latency = 100
    await bench.start()
    number = 0

    async def load(slot, combine, expected, outcome="ok", error_beat=None):
        nonlocal number
        job = make_job(bench, number, 0, number % 4, slot, combine, number % 3, rng.randrange(300, 2000))
        if error_beat is not None:
            bench.read_errors[job["in_addr"]] = error_beat
        rsp = await bench.run_load(job, outcome)
        bench.check(rsp["added"] == expected,
                    f"load {number} (slot {slot}, combine {combine}, {outcome}): added {rsp['added']}, "
                    f"expected {expected}")
        number += 1

    await load(11, 1, 0)  # COMBINE on a slot never written since reset
    await load(11, 1, 1)
    await load(11, 0, 0)  # NEW over a valid slot
    await load(11, 1, 1)
    await load(11, 0, 0, "read_err", error_beat=2)  # failed NEW clears the valid bit
    await load(11, 1, 0)  # so this COMBINE copies
    await load(11, 1, 1)
    await load(11, 1, 0, "read_err", error_beat=1)  # failed COMBINE: nothing added
    await load(11, 1, 1)  # the slot stayed valid

    dut.slot_inv.value = (1 << 5) | 11
    await FallingEdge(dut.clk)
    dut.slot_inv.value = 0
    bench.harq.invalidate(11)
    await load(11, 1, 0)  # COMBINE after SLOT_INVALIDATE

    # abort during the fetch ends without combining
    job = make_job(bench, number, 0, 1, 11, 1, 0, 6000)
    await bench.run_load(job, wait=False)
    for _ in range(150):
        await FallingEdge(dut.clk)
    bench.aborted.add(job["job"])
    dut.abort.value = (1 << JOB_BITS) | job["job"]
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    rsp = await bench.finish_load(job, table[0], bench.memory[job["in_addr"]], "abort")
    bench.check(rsp["added"] == 0, f"aborted COMBINE: added {rsp['added']}")
    number += 1
    await load(11, 1, 1)
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def punctured_groups(dut):
    """Groups wholly in the punctured part (P over 16) read only their own slot, also on slot 31."""
    rng = random.Random(seed() + 12)
    punctured = [variant("n384_r56", 17, 0, (0, 0, 0, 0)), variant("n192_r12", 33, 0, (0, 301, 611, 900)),
                 variant("n384_r56", 40, 9, (0, 500, 1001, 1999))]
    table = code_set() + punctured
    bench = Bench(dut, rng, table)
    await bench.start()
    slot_words = 384 // LANES
    reads = []
    cocotb.start_soon(watch_slot_reads(dut, reads))
    number = 0
    for code_index in range(len(table) - len(punctured), len(table)):
        code = table[code_index]
        # NEW and COMBINE on the last slot, then a NEW on the slot below it
        for rv, slot, combine, e_bits in [(0, 31, 0, code.buf_len), (2, 31, 1, rng.randrange(1, 9217)),
                                          (0, 30, 0, code.buf_len)]:
            reads.clear()
            await bench.run_load(make_job(bench, number, code_index, rv, slot, combine, number % 3, e_bits))
            first = slot * slot_words
            last = first + slot_words - 1
            outside = sorted({address for address in reads if not first <= address <= last})
            bench.check(not outside, f"{code.name} slot {slot}: soft buffer words {outside} read, "
                                     f"outside words {first} to {last}")
            number += 1
    bench.report()


# transmit path
class Transmit:
    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.write_errors = set()
        self.requests = deque()
        self.writes = deque()
        self.unanswered = deque()
        self.responses = deque()
        cocotb.start_soon(self.take_requests())
        cocotb.start_soon(self.take_data())
        cocotb.start_soon(self.give_responses())
        cocotb.start_soon(self.take_enc_responses())

    async def take_requests(self):
        dut, rng = self.dut, self.bench.rng
        while True:
            await FallingEdge(dut.clk)
            ready = int(rng.random() >= self.bench.stall)
            dut.enc_wr_req_ready.value = ready
            if ready and int(dut.enc_wr_req_valid.value):
                self.requests.append(DMA_REQ.unpack(int(dut.enc_wr_req.value)))

    async def take_data(self):
        dut, rng = self.dut, self.bench.rng
        data = bytearray()
        while True:
            await FallingEdge(dut.clk)
            ready = int(rng.random() >= self.bench.stall)
            dut.enc_wr_data_ready.value = ready
            if ready and int(dut.enc_wr_data_valid.value):
                beat = WDATA.unpack(int(dut.enc_wr_data.value))
                data += beat["data"].to_bytes(BEAT, "little")
                if beat["last"]:
                    if not self.requests:
                        self.bench.failures.append("encoded data without a request")
                        data = bytearray()
                        continue
                    request = self.requests.popleft()
                    self.writes.append((request, bytes(data)))
                    self.unanswered.append(request)
                    data = bytearray()

    async def give_responses(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not self.unanswered:
                continue
            request = self.unanswered.popleft()
            for _ in range(30):
                await FallingEdge(dut.clk)
            dut.enc_wr_rsp.value = WRSP.pack(job=request["job"], err=int(request["addr"] in self.write_errors))
            dut.enc_wr_rsp_valid.value = 1
            while not int(dut.enc_wr_rsp_ready.value):
                await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.enc_wr_rsp_valid.value = 0

    async def take_enc_responses(self):
        dut, rng = self.dut, self.bench.rng
        while True:
            await FallingEdge(dut.clk)
            ready = int(rng.random() >= self.bench.stall)
            dut.enc_rsp_ready.value = ready
            if ready and int(dut.enc_rsp_valid.value):
                self.responses.append(ENC_RSP.unpack(int(dut.enc_rsp.value)))

    async def send(self, header, codeword):
        dut, rng = self.dut, self.bench.rng
        dut.cw_hdr.value = CW_HDR.pack(**header)
        dut.cw_hdr_valid.value = 1
        while not int(dut.cw_hdr_ready.value):
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.cw_hdr_valid.value = 0
        if header["err"]:
            return
        total = len(codeword) // LANES
        for beat in range(total):
            while rng.random() < self.bench.stall:
                dut.cw_data_valid.value = 0
                await FallingEdge(dut.clk)
            symbols = codeword[LANES * beat : LANES * beat + LANES]
            word = sum(int(symbol) << (6 * lane) for lane, symbol in enumerate(symbols))
            dut.cw_data.value = (word << 1) | int(beat == total - 1)
            dut.cw_data_valid.value = 1
            while not int(dut.cw_data_ready.value):
                await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.cw_data_valid.value = 0


async def transmit_case(bench, transmit, number, code_index, rv, e_bits, err=False, write_error=False):
    code = bench.table[code_index]
    codeword = np.array([bench.rng.randrange(64) for _ in range(code.n)])
    address = 0x2000_0000 + 0x10000 * number + bench.rng.randrange(16)
    if write_error:
        transmit.write_errors.add(address)
    header = {"job": number % 8, "code": code_index, "rv": rv, "out_addr": address, "e_bits": e_bits,
              "err": int(err)}
    await transmit.send(header, codeword)
    return header, ratematch.tx(code, rv, e_bits, codeword)


async def check_transmit(bench, transmit, cases):
    for header, expected in cases:
        where = f"transmit job {header['job']} code {header['code']} rv {header['rv']} E {header['e_bits']}"
        for _ in range(20000):
            if transmit.responses:
                break
            await FallingEdge(bench.dut.clk)
        else:
            raise AssertionError(f"{where}: no response")
        rsp = transmit.responses.popleft()
        if header["err"]:
            status = ST_READ_ERR
        elif header["out_addr"] in transmit.write_errors:
            status = ST_WRITE_ERR
        else:
            status = ST_OK
        bench.check(rsp == {"job": header["job"], "status": status}, f"{where}: response {rsp}, status {status}")
        if header["err"]:
            continue
        request, data = transmit.writes.popleft()
        length = (header["e_bits"] + 7) // 8
        bench.check(request == {"addr": header["out_addr"], "len": length, "job": header["job"]},
                    f"{where}: write request {request}")
        bench.check(len(data) == (length + BEAT - 1) // BEAT * BEAT, f"{where}: {len(data)} bytes of beats")
        if data[:length] != expected:
            index = next(i for i in range(length) if data[i] != expected[i])
            bench.check(False, f"{where}: byte {index} is {data[index]:#04x}, expected {expected[index]:#04x}")


@cocotb.test(timeout_time=2_000_000 * CLK_NS, timeout_unit="ns")
async def transmit_codes(dut):
    """Rate-matched output of every code and redundancy version, E from 1 to 9,216."""
    rng = random.Random(seed() + 6)
    table = code_set()
    bench = Bench(dut, rng, table)
    await bench.start()
    transmit = Transmit(bench)
    cases = []
    number = 0
    for code_index, code in enumerate(table):
        lengths = [rng.randrange(1, 200), code.buf_len, rng.randrange(code.buf_len + 1, 9217), 9216]
        for rv in range(4):
            cases.append(await transmit_case(bench, transmit, number, code_index, rv, lengths[rv]))
            number += 1
    for e_bits in (1, 7, 8, 95, 96, 97, 127, 128, 129, 383, 384, 385):
        cases.append(await transmit_case(bench, transmit, number, number % len(table), number % 4, e_bits))
        number += 1
    await check_transmit(bench, transmit, cases)
    bench.report()


@cocotb.test(timeout_time=1_000_000 * CLK_NS, timeout_unit="ns")
async def transmit_errors(dut):
    """A header with err gets READ_ERR without a write, and a write error WRITE_ERR."""
    rng = random.Random(seed() + 7)
    table = code_set()
    bench = Bench(dut, rng, table)
    await bench.start()
    transmit = Transmit(bench)
    cases = []
    for number, (err, write_error) in enumerate([(False, False), (True, False), (False, True), (True, False),
                                                 (False, False)]):
        cases.append(await transmit_case(bench, transmit, number, number % 4, number % 4, rng.randrange(1, 3000),
                                         err=err, write_error=write_error))
    await check_transmit(bench, transmit, cases)
    bench.check(not transmit.writes, f"{len(transmit.writes)} writes left over")
    bench.report()


def run(name, sim=None, testcase=None):
    kl_sim.run_cocotb(
        toplevel="kl_ratematch",
        sources=SOURCES,
        test_module="test_kl_ratematch",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=21,
        sim=sim,
        testcase=testcase,
        timeout_s=3000,
    )


@pytest.mark.unit
def test_kl_ratematch():
    run("default")


@pytest.mark.unit
def test_kl_ratematch_verilator():
    run("verilator", sim="verilator")
