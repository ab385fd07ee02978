# Testbench of kl_jobq behind kl_regs, with behavioural memory and pipeline units
import os
import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Lock, ReadOnly, Timer
from cocotb.utils import get_sim_time

import kl_sim
from klmodel import code as codes
from klmodel import job

CLK_NS = 10

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_jobq"
SOURCES = ["rtl/kl_regs.f", "rtl/kl_jobq.f", "dv/unit/kl_jobq/tb_kl_jobq.sv"]

RING_BASE = 0x1000_0000
RING_STRIDE_BYTES = 0x10_0000
CPL_BASE = 0x2000_0000
IN_BASE = 0x4000_0000
OUT_BASE = 0x8000_0000
CODE_INDEX = 0
UNUSED_CODE = 5


async def start_reset(dut):
    """Assert reset with a falling edge, whatever value the simulator gave rst_n, before the clock runs."""
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0


class Struct:
    """Packed struct given from its most significant field down."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        word = int(word)
        values = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            values[name] = (word >> shift) & ((1 << width) - 1)
        return values


DMA_REQ = Struct(("addr", 64), ("len", 17), ("job", 3))
DMA_RDATA = Struct(("data", 128), ("count", 5), ("last", 1), ("err", 1), ("job", 3))
DMA_WDATA = Struct(("data", 128), ("last", 1))
DMA_WRSP = Struct(("job", 3), ("err", 1))
LOAD_REQ = Struct(("job", 3), ("code", 4), ("rv", 2), ("slot", 5), ("combine", 1), ("costs", 1), ("ctx", 2),
                  ("in_addr", 64), ("e_bits", 14))
LOAD_RSP = Struct(("job", 3), ("ctx", 2), ("status", 4), ("combined", 1), ("added", 1))
DEC_REQ = Struct(("job", 3), ("code", 4), ("ctx", 2), ("iter_limit", 5), ("offset", 8), ("out_addr", 64))
DEC_RSP = Struct(("job", 3), ("status", 4), ("iters", 5), ("weight", 10))
ENC_REQ = Struct(("job", 3), ("code", 4), ("rv", 2), ("in_addr", 64), ("out_addr", 64), ("e_bits", 14))
ENC_RSP = Struct(("job", 3), ("status", 4))
SLOT_INV = Struct(("valid", 1), ("slot", 5))
ABORT = Struct(("valid", 1), ("job", 3))
CTX_FREE = Struct(("valid", 1), ("ctx", 2))
HIST_EVENT = Struct(("code", 4), ("fail", 1), ("iters", 5), ("added", 1))


def cycle_now():
    return int(get_sim_time("ns")) // CLK_NS


def in_addr_of(tag):
    return IN_BASE + tag * 0x1000


def tag_of(in_addr):
    return (in_addr - IN_BASE) // 0x1000


def decode_result(tag):
    """What the behavioural decoder reports for a tag: status, iterations, syndrome weight."""
    if tag % 4 == 3:
        return job.DECODE_FAIL, 1 + tag % 30, 1 + tag % 700
    return job.OK, 1 + tag % 30, 0


class Lite:
    """AXI4-Lite manager, one access at a time, driven on the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.lock = Lock()

    def idle(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready", "awaddr", "awprot", "wdata", "wstrb",
                     "araddr", "arprot"):
            getattr(dut, f"s_axil_{name}").value = 0

    async def _send(self, channels):
        for valid, _ in channels:
            valid.value = 1
        pending = list(channels)
        while pending:
            fired = [pair for pair in pending if pair[1].value == 1]
            await FallingEdge(self.dut.clk)
            for pair in fired:
                pair[0].value = 0
                pending.remove(pair)

    async def write(self, addr, data, strb=0xF):
        dut = self.dut
        async with self.lock:
            await FallingEdge(dut.clk)
            dut.s_axil_awaddr.value = addr
            dut.s_axil_wdata.value = data & 0xFFFF_FFFF
            dut.s_axil_wstrb.value = strb
            await self._send([(dut.s_axil_awvalid, dut.s_axil_awready), (dut.s_axil_wvalid, dut.s_axil_wready)])
            dut.s_axil_bready.value = 1
            while dut.s_axil_bvalid.value != 1:
                await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.s_axil_bready.value = 0

    async def read(self, addr):
        dut = self.dut
        async with self.lock:
            await FallingEdge(dut.clk)
            dut.s_axil_araddr.value = addr
            await self._send([(dut.s_axil_arvalid, dut.s_axil_arready)])
            dut.s_axil_rready.value = 1
            while dut.s_axil_rvalid.value != 1:
                await FallingEdge(dut.clk)
            value = int(dut.s_axil_rdata.value)
            await FallingEdge(dut.clk)
            dut.s_axil_rready.value = 0
            return value


class Env:
    """Memory, AXI manager and pipeline units around the job queue, plus the software driver."""

    def __init__(self, dut, seed=1, latency=200):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lite = Lite(dut)
        self.latency = latency
        self.cpl_latency = 30
        self.memory = {}
        self.errors = []

        # injected faults and timing
        self.desc_errors = set()
        self.cpl_errors = set()
        self.cpl_failed = []
        self.read_errors = set()
        self.write_errors = set()
        self.load_cycles = {}
        self.dec_cycles = {}
        self.enc_cycles = {}
        self.enc_stall = False
        self.dec_stall = False
        self.ready_chance = 0.8
        self.hist_rng = random.Random(seed + 1)
        self.hist_ready_chance = 1.0
        self.hist_hold = False

        # what the units saw
        self.aborted = set()
        self.desc_reads = []
        self.desc_arrivals = []
        self.enc_offered = {}
        self.desc_outstanding = 0
        self.max_desc_outstanding = 0
        self.loads = []
        self.slot_owner = {}
        self.slot_valid = 0
        self.slot_invalidates = []
        self.load_aborts = []
        self.dec_aborts = []
        self.enc_requests = []
        self.dec_requests = []
        self.job_tag = {}
        self.ctx_owner = {}
        self.load_added = {}
        self.takes = {}

        # software view
        self.ring_size = [4] * job.RINGS
        self.ring_head = [0] * job.RINGS
        self.ring_posted = [0] * job.RINGS
        self.cpl_size = 4
        self.cpl_tail = 0
        self.cpl_position = 0
        self.consume = True
        self.records = {}
        self.record_order = []
        self.posted = {}
        self.placed = {}
        self.table = job.CodeTable()
        self.next_tag = 1
        self.epoch = 0
        self.clocked = False

    # memory
    def write_bytes(self, addr, data):
        for offset, byte in enumerate(data):
            self.memory[addr + offset] = byte

    def read_bytes(self, addr, length):
        return bytes(self.memory.get(addr + offset, 0) for offset in range(length))

    def fail(self, message):
        self.errors.append(f"cycle {cycle_now()}: {message}")

    # start-up
    async def reset(self):
        dut = self.dut
        self.lite.idle()
        self.quiet()
        await start_reset(dut)
        if not self.clocked:
            cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start(start_high=False))
            self.clocked = True
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def quiet(self):
        dut = self.dut
        for name in ("desc_rd_req_ready", "desc_rd_data", "desc_rd_data_valid", "cpl_wr_req_ready",
                     "cpl_wr_data_ready", "cpl_wr_rsp", "cpl_wr_rsp_valid", "dma_busy", "load_req_ready",
                     "load_rsp", "load_rsp_valid", "slot_valid", "dec_req_ready", "ctx_free", "dec_rsp",
                     "dec_rsp_valid", "enc_req_ready", "enc_rsp", "enc_rsp_valid", "hist_event_ready"):
            getattr(dut, name).value = 0

    async def start(self, code_names=("n192_r12",)):
        await self.reset()
        for proc in (self.desc_reader, self.cpl_writer, self.ratematch, self.decoder, self.encoder,
                     self.busy_line, self.consumer, self.hist_sink):
            cocotb.start_soon(proc())
        await ClockCycles(self.dut.clk, 800)
        for index, name in enumerate(code_names):
            await self.load_code(index, codes.load(name))

    async def load_code(self, index, code):
        dim, rm, k0_01, k0_23, entries = job.code_register_values(code)
        await self.lite.write(job.CODE_SEL, index)
        for addr, value in ((job.CODE_DIM, dim), (job.CODE_RM, rm), (job.CODE_K0_01, k0_01),
                            (job.CODE_K0_23, k0_23)):
            await self.lite.write(addr, value)
        # codes of the earlier releases leave CODE_COUNT and CODE_CNP at their reset values
        if code.count or code.cnp:
            await self.lite.write(job.CODE_COUNT, code.count)
            await self.lite.write(job.CODE_CNP, code.cnp)
        for entry, word in enumerate(entries):
            address = job.CODE_ENTRY + 4 * entry
            if entry >= job.LOW_ENTRIES:
                address = job.CODE_ENTRY_HIGH + 4 * (entry - job.LOW_ENTRIES)
            await self.lite.write(address, word)
        await self.lite.write(job.CODE_CTRL, job.CODE_COMMIT)
        for _ in range(50):
            status = await self.lite.read(job.CODE_STATUS)
            if not status & 2:
                break
        self.table.load(index, code)
        assert status == 1, f"code {index}: CODE_STATUS {status:#x}, expected 0x1"
        aligned = await self.lite.read(job.CODE_ALIGN)
        assert aligned == self.table.aligned(index), f"code {index}: CODE_ALIGN {aligned:#x}"

    async def setup_rings(self, ring_size=4, cpl_size=4, enable=(0, 1, 2, 3), cpl_enable=True):
        lite = self.lite
        for ring in range(job.RINGS):
            base = ring * job.RING_STRIDE
            await lite.write(job.RING_CTRL + base, 0)
            await lite.write(job.RING_BASE_LO + base, (RING_BASE + ring * RING_STRIDE_BYTES) & 0xFFFF_FFFF)
            await lite.write(job.RING_BASE_HI + base, 0)
            await lite.write(job.RING_SIZE + base, ring_size)
            self.ring_size[ring] = ring_size
            self.ring_head[ring] = 0
        await lite.write(job.CPL_BASE_LO, CPL_BASE)
        await lite.write(job.CPL_BASE_HI, 0)
        await lite.write(job.CPL_SIZE, cpl_size)
        self.cpl_size = cpl_size
        self.cpl_tail = 0
        self.cpl_position = 0
        await lite.write(job.CPL_TAIL, 0)
        await lite.write(job.CPL_CTRL, int(cpl_enable))
        for ring in enable:
            await lite.write(job.RING_CTRL + ring * job.RING_STRIDE, 1)

    # software producer
    def descriptor(self, op=job.DECODE, slot=0, combine=0, code=CODE_INDEX, e_bits=400, iter_limit=0, **extra):
        tag = self.next_tag
        self.next_tag += 1
        desc = job.Descriptor(tag=tag, op=op, code=code, rv=tag % 4, slot=slot, combine=combine,
                              iter_limit=iter_limit, e_bits=e_bits, in_addr=in_addr_of(tag),
                              out_addr=OUT_BASE + tag * 0x1000)
        for name, value in extra.items():
            setattr(desc, name, value)
        return desc

    def place(self, ring, desc):
        """Write a descriptor at the software head without publishing it."""
        index = self.ring_head[ring]
        addr = RING_BASE + ring * RING_STRIDE_BYTES + index * 32
        self.write_bytes(addr, desc.pack())
        self.posted[desc.tag] = (ring, index, desc)
        self.placed.setdefault(addr, []).append(desc.tag)
        self.ring_head[ring] = (index + 1) % (1 << self.ring_size[ring])
        return index

    async def publish(self, ring):
        await self.lite.write(job.RING_HEAD + ring * job.RING_STRIDE, self.ring_head[ring])

    async def post(self, ring, descs):
        for desc in descs:
            self.place(ring, desc)
        await self.publish(ring)

    async def abort(self, tag):
        self.aborted.add(tag)
        await self.lite.write(job.ABORT, tag)

    def posted_ring_of_addr(self, addr):
        for ring in range(job.RINGS):
            base = RING_BASE + ring * RING_STRIDE_BYTES
            if base <= addr < base + RING_STRIDE_BYTES:
                return ring
        return None

    def desc_addr(self, ring, index):
        return RING_BASE + ring * RING_STRIDE_BYTES + index * 32

    # software consumer of the completion ring
    async def consumer(self):
        while True:
            await ClockCycles(self.dut.clk, 20)
            if not self.consume:
                continue
            head = await self.lite.read(job.CPL_HEAD)
            moved = False
            while self.cpl_tail != head:
                addr = CPL_BASE + self.cpl_tail * 16
                data = self.read_bytes(addr, 16)
                record = job.Completion.unpack(data)
                if any(job.record_reserved_bits(data)):
                    self.fail(f"reserved record bits set at {addr:#x}")
                if addr in self.cpl_failed:
                    self.cpl_failed.remove(addr)
                else:
                    phase = job.phase_of(self.cpl_position, self.cpl_size)
                    if record.phase != phase:
                        self.fail(f"record {self.cpl_position} phase {record.phase}, expected {phase}")
                    self.records.setdefault((record.ring, record.index, record.tag), []).append(record)
                    self.record_order.append(record)
                self.cpl_position += 1
                self.cpl_tail = (self.cpl_tail + 1) % (1 << self.cpl_size)
                moved = True
            if moved:
                await self.lite.write(job.CPL_TAIL, self.cpl_tail)

    # descriptor reads, in order, with a fixed latency
    async def desc_reader(self):
        dut = self.dut
        waiting = deque()
        beats = deque()
        epoch = self.epoch
        while True:
            await FallingEdge(dut.clk)
            if epoch != self.epoch:
                epoch = self.epoch
                waiting = deque()
                beats = deque()
            now = cycle_now()
            ready = self.rng.random() < self.ready_chance
            dut.desc_rd_req_ready.value = int(ready)
            if ready and dut.desc_rd_req_valid.value == 1:
                req = DMA_REQ.unpack(dut.desc_rd_req.value)
                if req["len"] != 32 or req["addr"] % 32:
                    self.fail(f"descriptor read {req}")
                waiting.append((now + self.latency, req))
                self.desc_reads.append((now, req["addr"]))
                self.desc_outstanding += 1
                self.max_desc_outstanding = max(self.max_desc_outstanding, self.desc_outstanding)
            if not beats and waiting and waiting[0][0] <= now:
                _, req = waiting.popleft()
                data = self.read_bytes(req["addr"], 32)
                if req["addr"] in self.desc_errors:
                    if self.rng.random() < 0.5:
                        beats.append(dict(data=0, count=16, last=1, err=1, job=req["job"], addr=req["addr"]))
                    else:
                        beats.append(dict(data=int.from_bytes(data[:16], "little"), count=16, job=req["job"]))
                        beats.append(dict(data=0, count=16, last=1, err=1, job=req["job"], addr=req["addr"]))
                else:
                    beats.append(dict(data=int.from_bytes(data[:16], "little"), count=16, job=req["job"]))
                    beats.append(dict(data=int.from_bytes(data[16:], "little"), count=16, last=1, job=req["job"],
                                      addr=req["addr"]))
            if beats:
                beat = beats.popleft()
                dut.desc_rd_data.value = DMA_RDATA.pack(**{k: v for k, v in beat.items() if k != "addr"})
                dut.desc_rd_data_valid.value = 1
                if dut.desc_rd_data_ready.value != 1:
                    self.fail("descriptor data not taken")
                if beat.get("last"):
                    self.desc_outstanding -= 1
                    self.desc_arrivals.append((now, beat["addr"]))
            else:
                dut.desc_rd_data_valid.value = 0

    # completion record writes, answered in order
    async def cpl_writer(self):
        dut = self.dut
        requests = deque()
        answers = deque()
        self.cpl_outstanding = 0
        epoch = self.epoch
        while True:
            await FallingEdge(dut.clk)
            if epoch != self.epoch:
                epoch = self.epoch
                requests = deque()
                answers = deque()
            now = cycle_now()
            req_ready = self.rng.random() < self.ready_chance
            data_ready = self.rng.random() < self.ready_chance
            dut.cpl_wr_req_ready.value = int(req_ready)
            dut.cpl_wr_data_ready.value = int(data_ready)
            if req_ready and dut.cpl_wr_req_valid.value == 1:
                req = DMA_REQ.unpack(dut.cpl_wr_req.value)
                if req["len"] != 16 or req["addr"] % 16:
                    self.fail(f"record write {req}")
                requests.append(req)
                self.cpl_outstanding += 1
            if data_ready and dut.cpl_wr_data_valid.value == 1:
                beat = DMA_WDATA.unpack(dut.cpl_wr_data.value)
                if not requests or not beat["last"]:
                    self.fail("record beat without its request")
                else:
                    req = requests.popleft()
                    err = req["addr"] in self.cpl_errors
                    if err:
                        self.cpl_errors.discard(req["addr"])
                        self.cpl_failed.append(req["addr"])
                    else:
                        self.write_bytes(req["addr"], beat["data"].to_bytes(16, "little"))
                    answers.append((now + self.cpl_latency, dict(job=req["job"], err=int(err))))
            if answers and answers[0][0] <= now:
                _, rsp = answers.popleft()
                dut.cpl_wr_rsp.value = DMA_WRSP.pack(**rsp)
                dut.cpl_wr_rsp_valid.value = 1
                self.cpl_outstanding -= 1
            else:
                dut.cpl_wr_rsp_valid.value = 0

    async def busy_line(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.dut.dma_busy.value = int(self.desc_outstanding > 0 or getattr(self, "cpl_outstanding", 0) > 0)

    # HARQ load path
    async def ratematch(self):
        dut = self.dut
        loading = {}
        answers = deque()
        epoch = self.epoch
        while True:
            await FallingEdge(dut.clk)
            if epoch != self.epoch:
                epoch = self.epoch
                loading = {}
                answers = deque()
            now = cycle_now()

            inv = SLOT_INV.unpack(dut.slot_inv.value)
            if inv["valid"]:
                if any(entry["slot"] == inv["slot"] and not entry["costs"] for entry in loading.values()):
                    self.fail(f"slot {inv['slot']} invalidated while a job loads it")
                self.slot_valid &= ~(1 << inv["slot"])
                self.slot_invalidates.append((now, inv["slot"]))

            abort = ABORT.unpack(dut.load_abort.value)
            if abort["valid"]:
                self.load_aborts.append((now, abort["job"]))
                entry = loading.get(abort["job"])
                if entry is not None and now < entry["combine_at"]:
                    entry["done_at"] = now + 3
                    entry["aborted"] = True

            ready = self.rng.random() < self.ready_chance
            dut.load_req_ready.value = int(ready)
            if ready and dut.load_req_valid.value == 1:
                req = LOAD_REQ.unpack(dut.load_req.value)
                tag = tag_of(req["in_addr"])
                if req["job"] in loading:
                    self.fail(f"job {req['job']} loads twice")
                posted = self.posted.get(tag)
                if posted is not None:
                    desc = posted[2]
                    if req["costs"] != int(desc.op == job.COSTS) or req["e_bits"] != desc.e_bits:
                        self.fail(f"tag {tag}: load request {req} for OP {desc.op}, E {desc.e_bits}")
                # a symbol-cost job holds no slot, so only bit-LLR loads may not share one
                if not req["costs"] and any(entry["slot"] == req["slot"] and not entry["costs"]
                                            for entry in loading.values()):
                    self.fail(f"slot {req['slot']} loaded by two jobs")
                owner = self.ctx_owner.get(req["ctx"])
                decoded = any(entry["tag"] == owner for entry in self.dec_requests)
                # a job aborted while it waited for a decoder slot hands its context back inside the queue
                if owner is not None and not (owner in self.aborted and not decoded):
                    self.fail(f"context {req['ctx']} given to tag {tag} while tag {owner} holds it")
                self.ctx_owner[req["ctx"]] = tag
                self.job_tag[req["job"]] = tag
                duration = self.load_cycles.get(tag, self.rng.randrange(20, 120))
                combine_at = now + duration if req["costs"] else now + duration - 10
                loading[req["job"]] = dict(req, tag=tag, done_at=now + duration, combine_at=combine_at,
                                           aborted=False)
                self.loads.append(dict(req, tag=tag, cycle=now, slot_was_valid=bool(self.slot_valid >> req["slot"] & 1)))

            for job_id, entry in list(loading.items()):
                if entry["done_at"] <= now:
                    del loading[job_id]
                    added = 0
                    if entry["aborted"]:
                        status, combined = job.ABORTED, 0
                    elif entry["in_addr"] in self.read_errors:
                        status, combined = job.READ_ERR, 0
                    elif entry["costs"]:
                        status, combined = job.OK, 0
                    else:
                        status, combined = job.OK, 1
                        added = int(bool(entry["combine"]) and bool(self.slot_valid >> entry["slot"] & 1))
                        self.slot_valid |= 1 << entry["slot"]
                    if status != job.OK:
                        self.ctx_owner.pop(entry["ctx"], None)
                    self.load_added[entry["tag"]] = added
                    answers.append(dict(job=job_id, ctx=entry["ctx"], status=status, combined=combined,
                                        added=added))

            if answers:
                dut.load_rsp.value = LOAD_RSP.pack(**answers.popleft())
                dut.load_rsp_valid.value = 1
            else:
                dut.load_rsp_valid.value = 0
            dut.slot_valid.value = self.slot_valid

    # two decoder slots and the unload behind them
    async def decoder(self):
        dut = self.dut
        running = {}
        frees = deque()
        answers = deque()
        epoch = self.epoch
        while True:
            await FallingEdge(dut.clk)
            if epoch != self.epoch:
                epoch = self.epoch
                running = {}
                frees = deque()
                answers = deque()
            now = cycle_now()

            abort = ABORT.unpack(dut.dec_abort.value)
            if abort["valid"]:
                self.dec_aborts.append((now, abort["job"]))
                entry = running.get(abort["job"])
                if entry is not None and not entry["unloading"]:
                    entry["done_at"] = min(entry["done_at"], now + 5)
                    entry["aborted"] = True

            ready = len(running) < 2 and not self.dec_stall
            dut.dec_req_ready.value = int(ready)
            if ready and dut.dec_req_valid.value == 1:
                req = DEC_REQ.unpack(dut.dec_req.value)
                tag = self.job_tag.get(req["job"])
                if self.ctx_owner.get(req["ctx"]) != tag:
                    self.fail(f"decode of tag {tag} on context {req['ctx']} that it does not hold")
                self.dec_requests.append(dict(req, tag=tag, cycle=now))
                duration = self.dec_cycles.get(tag, self.rng.randrange(30, 200))
                running[req["job"]] = dict(req, tag=tag, done_at=now + duration, aborted=False, unloading=False)

            for job_id, entry in list(running.items()):
                if entry["done_at"] <= now and not entry["unloading"]:
                    entry["unloading"] = True
                    entry["unload_at"] = now + 20
                    frees.append(entry["ctx"])
                if entry["unloading"] and entry["unload_at"] <= now:
                    del running[job_id]
                    if entry["aborted"]:
                        answers.append(dict(job=job_id, status=job.ABORTED))
                    else:
                        status, iters, weight = decode_result(entry["tag"])
                        if entry["out_addr"] in self.write_errors:
                            status = job.WRITE_ERR
                        answers.append(dict(job=job_id, status=status, iters=iters, weight=weight))

            if frees:
                ctx = frees.popleft()
                self.ctx_owner.pop(ctx, None)
                dut.ctx_free.value = CTX_FREE.pack(valid=1, ctx=ctx)
            else:
                dut.ctx_free.value = 0
            if answers:
                dut.dec_rsp.value = DEC_RSP.pack(**answers.popleft())
                dut.dec_rsp_valid.value = 1
            else:
                dut.dec_rsp_valid.value = 0

    async def encoder(self):
        dut = self.dut
        running = deque()
        epoch = self.epoch
        while True:
            await FallingEdge(dut.clk)
            if epoch != self.epoch:
                epoch = self.epoch
                running = deque()
            now = cycle_now()
            ready = not self.enc_stall and not running and self.rng.random() < self.ready_chance
            dut.enc_req_ready.value = int(ready)
            if dut.enc_req_valid.value == 1:
                offered = tag_of(ENC_REQ.unpack(dut.enc_req.value)["in_addr"])
                self.enc_offered.setdefault(offered, now)
            if ready and dut.enc_req_valid.value == 1:
                req = ENC_REQ.unpack(dut.enc_req.value)
                tag = tag_of(req["in_addr"])
                self.enc_requests.append(dict(req, tag=tag, cycle=now))
                duration = self.enc_cycles.get(tag, self.rng.randrange(10, 60))
                running.append(dict(req, tag=tag, done_at=now + duration))
            if running and running[0]["done_at"] <= now:
                entry = running.popleft()
                status = job.OK
                if entry["in_addr"] in self.read_errors:
                    status = job.READ_ERR
                elif entry["out_addr"] in self.write_errors:
                    status = job.WRITE_ERR
                dut.enc_rsp.value = ENC_RSP.pack(job=entry["job"], status=status)
                dut.enc_rsp_valid.value = 1
            else:
                dut.enc_rsp_valid.value = 0

    # histogram unit, with a ready from a register
    async def hist_sink(self):
        dut = self.dut
        take = dut.u_jobq.take_valid
        record = dut.u_jobq.take_record
        while True:
            await FallingEdge(dut.clk)
            ready = not self.hist_hold and (self.hist_ready_chance >= 1.0 or
                                            self.hist_rng.random() < self.hist_ready_chance)
            dut.hist_event_ready.value = int(ready)
            await ReadOnly()
            if dut.rst_n.value != 1:
                continue
            taken = take.value == 1
            valid = dut.hist_event_valid.value == 1
            if valid and not ready:
                self.fail("histogram event while hist_event_ready is low")
            if taken and not ready:
                self.fail("record started while hist_event_ready is low")
            if valid and not taken:
                self.fail("histogram event with no record started")
            if taken:
                started = job.Completion.unpack(int(record.value).to_bytes(16, "little"))
                event = HIST_EVENT.unpack(dut.hist_event.value) if valid else None
                key = (started.ring, started.index, started.tag)
                self.takes.setdefault(key, []).append(dict(cycle=cycle_now(), event=event))

    # expectations
    def expected(self, desc):
        """Record fields the job should complete with, from the model and the units' rules."""
        checker = job.JobModel()
        checker.table = self.table
        status = checker.check_descriptor(desc)
        if status is not None:
            return dict(status=status, combined=0, iterations=0, weight=0)
        if desc.op == job.ENCODE:
            if desc.in_addr in self.read_errors:
                return dict(status=job.READ_ERR, combined=0, iterations=0, weight=0)
            if desc.out_addr in self.write_errors:
                return dict(status=job.WRITE_ERR, combined=0, iterations=0, weight=0)
            return dict(status=job.OK, combined=0, iterations=0, weight=0)
        if desc.in_addr in self.read_errors:
            return dict(status=job.READ_ERR, combined=0, iterations=0, weight=0)
        status, iters, weight = decode_result(desc.tag)
        if desc.out_addr in self.write_errors:
            status = job.WRITE_ERR
        return dict(status=status, combined=int(desc.op == job.DECODE), iterations=iters, weight=weight)

    def record_of(self, tag):
        ring, index, _ = self.posted[tag]
        found = self.records.get((ring, index, tag), [])
        return found[0] if len(found) == 1 else None

    async def wait_records(self, count, limit=60_000):
        for _ in range(limit // 50):
            if len(self.record_order) >= count:
                return
            await ClockCycles(self.dut.clk, 50)
        raise AssertionError(f"{len(self.record_order)} of {count} records after {limit} cycles")

    def check_once(self, tags, overrides=None):
        """Every tag completed exactly once with the expected fields."""
        overrides = overrides or {}
        for tag in tags:
            ring, index, desc = self.posted[tag]
            found = self.records.get((ring, index, tag), [])
            if len(found) != 1:
                self.fail(f"tag {tag} ring {ring} index {index}: {len(found)} records")
                continue
            record = found[0]
            want = self.expected(desc)
            want.update(overrides.get(tag, {}))
            got = dict(status=record.status, combined=record.combined, iterations=record.iterations,
                       weight=record.weight)
            if got != want:
                self.fail(f"tag {tag}: record {got}, expected {want}")
            self.check_event(tag, want)
        known = {(ring, index, tag) for tag, (ring, index, _) in self.posted.items()}
        for key, found in self.records.items():
            if key not in known and key[2] != 0:
                self.fail(f"record for {key} that was never posted")

    def check_event(self, tag, want):
        """The record of tag was started once, with an event exactly when it is a counted decode."""
        ring, index, desc = self.posted[tag]
        takes = self.takes.get((ring, index, tag), [])
        if len(takes) != 1:
            self.fail(f"tag {tag}: record started {len(takes)} times")
            return
        event = takes[0]["event"]
        if desc.op == job.ENCODE or want["status"] not in (job.OK, job.DECODE_FAIL):
            if event is not None:
                self.fail(f"tag {tag} with status {want['status']}: histogram event {event}")
            return
        expect = dict(code=desc.code, fail=int(want["status"] == job.DECODE_FAIL), iters=want["iterations"],
                      added=self.load_added.get(tag, 0))
        if event != expect:
            self.fail(f"tag {tag}: histogram event {event}, expected {expect}")

    def check_slot_order(self):
        """Loads of one HARQ slot never overlap and follow the order the descriptors were read."""
        read_order = {tag: position for position, tag in enumerate(
            sorted(tags_by_lap(self, self.desc_reads), key=lambda t: tags_by_lap(self, self.desc_reads)[t]))}
        by_slot = {}
        for load in self.loads:
            if not load["costs"]:
                by_slot.setdefault(load["slot"], []).append(load["tag"])
        for slot, tags in by_slot.items():
            positions = [read_order.get(tag, -1) for tag in tags]
            if positions != sorted(positions):
                self.fail(f"slot {slot} loaded in order {tags}, read order {positions}")

    def assert_clean(self):
        assert not self.errors, "\n".join(self.errors[:20])


def collect_ring_dispatch(env):
    """Per ring, tags in the order they left for a unit or completed without one."""
    order = {}
    for load in env.loads:
        ring, index, _ = env.posted[load["tag"]]
        order.setdefault(ring, []).append((load["cycle"], index))
    for req in env.enc_requests:
        ring, index, _ = env.posted[req["tag"]]
        order.setdefault(ring, []).append((req["cycle"], index))
    return {ring: [index for _, index in sorted(items)] for ring, items in order.items()}


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def random_traffic(dut):
    env = Env(dut, seed=101, latency=60)
    env.hist_ready_chance = 0.7
    await env.start()
    await env.setup_rings(ring_size=4, cpl_size=3)
    rng = random.Random(5)
    tags = []
    for _ in range(80):
        ring = rng.randrange(4)
        kind = rng.random()
        if kind < 0.45:
            desc = env.descriptor(op=job.DECODE, slot=rng.randrange(4), combine=rng.randrange(2))
        elif kind < 0.8:
            desc = env.descriptor(op=job.ENCODE)
        elif kind < 0.85:
            desc = env.descriptor(op=rng.choice((2, 3)))
        elif kind < 0.9:
            desc = env.descriptor(e_bits=rng.choice((0, 9217, 0xFFFF)))
        elif kind < 0.95:
            desc = env.descriptor(code=UNUSED_CODE)
        else:
            desc = env.descriptor(iter_limit=31)
        if rng.random() < 0.08:
            env.read_errors.add(desc.in_addr)
        if rng.random() < 0.08:
            env.write_errors.add(desc.out_addr)
        while sum(1 for t in tags if env.posted[t][0] == ring and env.record_of(t) is None) >= 12:
            await ClockCycles(dut.clk, 100)
        env.place(ring, desc)
        tags.append(desc.tag)
        if rng.random() < 0.4:
            await env.publish(ring)
        if rng.random() < 0.2:
            await ClockCycles(dut.clk, rng.randrange(200))
    for ring in range(4):
        await env.publish(ring)
    await env.wait_records(len(tags), limit=150_000)
    await ClockCycles(dut.clk, 200)
    env.check_once(tags)
    env.check_slot_order()
    for ring, indices in collect_ring_dispatch(env).items():
        unwrapped = [i for i in indices]
        laps = 0
        previous = -1
        ordered = []
        for index in unwrapped:
            if index <= previous:
                laps += 1
            previous = index
            ordered.append(laps * 16 + index)
        if ordered != sorted(ordered):
            env.fail(f"ring {ring} dispatched out of order: {indices}")
    assert await env.lite.read(job.STATUS) == 1
    for ring in range(4):
        assert await env.lite.read(job.RING_TAIL + ring * job.RING_STRIDE) == env.ring_head[ring]
    env.assert_clean()


def tags_by_lap(env, events):
    """Map (cycle, descriptor address) events to tags, the n-th event of an address to its n-th tag."""
    seen = {}
    mapped = {}
    for cycle, addr in events:
        lap = seen.get(addr, 0)
        seen[addr] = lap + 1
        placed = env.placed.get(addr, [])
        if lap < len(placed):
            mapped.setdefault(placed[lap], cycle)
    return mapped


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def ring_priority(dut):
    env = Env(dut, seed=7, latency=40)
    await env.start()
    await env.setup_rings(enable=())
    tags = []
    for ring in range(4):
        descs = [env.descriptor(op=job.ENCODE) for _ in range(8)]
        tags += [d.tag for d in descs]
        await env.post(ring, descs)
    for ring in (3, 2, 1, 0):
        await env.lite.write(job.RING_CTRL + ring * job.RING_STRIDE, 1)

    async def stalls():
        rng = random.Random(8)
        while True:
            env.enc_stall = rng.random() < 0.5
            await ClockCycles(dut.clk, rng.randrange(5, 120))

    stall = cocotb.start_soon(stalls())
    await env.wait_records(len(tags))
    stall.cancel()
    env.check_once(tags)

    # a request is chosen the cycle before it is first offered; no higher-priority descriptor that had
    # arrived a few cycles before that may still be waiting
    arrived = tags_by_lap(env, env.desc_arrivals)
    offered = env.enc_offered
    for tag in tags:
        ring = env.posted[tag][0]
        chosen = offered[tag] - 1
        for other in tags:
            if env.posted[other][0] < ring and arrived[other] <= chosen - 4 and offered[other] > offered[tag]:
                env.fail(f"tag {tag} of ring {ring} went at {chosen} before tag {other} "
                         f"of ring {env.posted[other][0]} that arrived at {arrived[other]}")
    for ring, indices in collect_ring_dispatch(env).items():
        if indices != sorted(indices):
            env.fail(f"ring {ring} dispatched out of order: {indices}")
    env.assert_clean()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def prefetch_hides_latency(dut):
    env = Env(dut, seed=3, latency=200)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings(ring_size=6, cpl_size=6)
    descs = [env.descriptor(op=3) for _ in range(40)]
    start = cycle_now()
    await env.post(0, descs)
    await env.wait_records(40)
    elapsed = cycle_now() - start
    env.check_once([d.tag for d in descs])
    assert env.max_desc_outstanding >= 4, f"only {env.max_desc_outstanding} descriptor reads in flight"
    assert elapsed < 40 * 200 // 3, f"40 descriptors took {elapsed} cycles"
    env.assert_clean()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def slot_serialization(dut):
    env = Env(dut, seed=9, latency=30)
    await env.start()
    await env.setup_rings()
    first = env.descriptor(slot=5, combine=0)
    second = env.descriptor(slot=5, combine=1)
    behind = env.descriptor(op=job.ENCODE)
    other = [env.descriptor(slot=6), env.descriptor(op=job.ENCODE), env.descriptor(slot=7)]
    cross = env.descriptor(slot=5, combine=1)
    env.load_cycles[first.tag] = 800
    await env.post(0, [first, second, behind])
    await ClockCycles(dut.clk, 150)
    await env.post(1, other + [cross])
    await env.wait_records(7)
    loads = {load["tag"]: load for load in env.loads}
    first_done = loads[first.tag]["cycle"] + 800
    assert loads[second.tag]["cycle"] >= first_done, "second job on the slot did not wait"
    assert loads[second.tag]["slot_was_valid"], "the COMBINE did not see the slot written by the NEW"
    assert loads[cross.tag]["cycle"] > loads[second.tag]["cycle"]
    behind_cycle = next(r["cycle"] for r in env.enc_requests if r["tag"] == behind.tag)
    assert behind_cycle > loads[second.tag]["cycle"], "a job passed the head of its ring"
    for desc in other:
        cycle = loads[desc.tag]["cycle"] if desc.tag in loads else next(
            r["cycle"] for r in env.enc_requests if r["tag"] == desc.tag)
        assert cycle < first_done, f"ring 1 waited for ring 0's slot (tag {desc.tag})"
    env.check_once([first.tag, second.tag, behind.tag, cross.tag] + [d.tag for d in other])
    env.check_slot_order()
    env.assert_clean()


# code 0 starts every RV on a symbol, code 1 (k0 of 0, 401, 790 and 1191) only RV 0
COST_CODES = ("n192_r12", "n288_r23")
ABORTED_RECORD = dict(status=job.ABORTED, combined=0, iterations=0, weight=0)


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def cost_descriptor_checks(dut):
    """OP 2 and OP 3 descriptors that complete at once read no data, and BAD_CODE wins over the RV check."""
    env = Env(dut, seed=23, latency=40)
    await env.start(code_names=COST_CODES)
    await env.setup_rings()
    cases = [
        (dict(op=job.COSTS, combine=1, e_bits=10), job.BAD_DESC),
        (dict(op=job.COSTS, e_bits=0), job.BAD_DESC),
        (dict(op=job.COSTS, e_bits=1537), job.BAD_DESC),
        (dict(op=job.COSTS, e_bits=9216), job.BAD_DESC),
        (dict(op=job.COSTS, code=1, rv=1, e_bits=10), job.BAD_DESC),
        (dict(op=job.COSTS, code=1, rv=3, e_bits=1536), job.BAD_DESC),
        (dict(op=3, e_bits=10), job.BAD_DESC),
        (dict(op=3, code=UNUSED_CODE), job.BAD_DESC),
        (dict(op=job.COSTS, code=UNUSED_CODE, combine=1), job.BAD_DESC),
        (dict(op=job.COSTS, code=UNUSED_CODE, rv=1, e_bits=10), job.BAD_CODE),
        (dict(op=job.COSTS, code=UNUSED_CODE, rv=0, e_bits=1536), job.BAD_CODE),
        (dict(op=job.COSTS, code=1, rv=0, e_bits=1536), job.OK),
        (dict(op=job.COSTS, code=0, rv=2, e_bits=1), job.OK),
        (dict(op=job.COSTS, code=0, rv=3, e_bits=1023, slot=31), job.OK),
        (dict(op=job.COSTS, code=0, rv=1, e_bits=1024, iter_limit=30), job.OK),
        (dict(op=job.DECODE, code=1, rv=1, e_bits=1537), job.OK),
    ]
    checker = job.JobModel()
    checker.table = env.table
    descs = []
    for fields, status in cases:
        desc = env.descriptor(**fields)
        seen = checker.check_descriptor(desc)
        assert (seen or job.OK) == status, f"model gives {seen} for {fields}, the specification {status}"
        descs.append(desc)
    await env.post(0, descs[:8])
    await env.post(1, descs[8:])
    await env.wait_records(len(descs))
    await ClockCycles(dut.clk, 100)
    env.check_once([desc.tag for desc in descs])

    used = {load["tag"] for load in env.loads} | {req["tag"] for req in env.enc_requests}
    for desc, (fields, status) in zip(descs, cases):
        if status != job.OK and desc.tag in used:
            env.fail(f"{fields}: refused with {status} but its data was read")
        if status == job.OK and desc.tag not in used:
            env.fail(f"{fields}: completed without a load")
    assert not env.slot_invalidates, f"slot invalidates {env.slot_invalidates}"
    assert env.slot_valid == 1 << descs[-1].slot, f"slot_valid {env.slot_valid:#x}"
    env.assert_clean()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def cost_job_ignores_slot(dut):
    """A cost job naming a held slot goes at once, and jobs on that slot keep the order of the bit jobs."""
    env = Env(dut, seed=29, latency=30)
    env.ready_chance = 1.0
    await env.start(code_names=COST_CODES)
    await env.setup_rings()

    # bit NEW, cost, bit COMBINE on one slot: the COMBINE waits for the NEW only
    new = env.descriptor(slot=4)
    cost = env.descriptor(op=job.COSTS, slot=4, rv=0, e_bits=192)
    combine = env.descriptor(slot=4, combine=1)
    env.load_cycles[new.tag] = 600
    env.load_cycles[cost.tag] = 1500
    env.load_cycles[combine.tag] = 40
    env.dec_cycles[new.tag] = 30
    env.dec_cycles[combine.tag] = 30
    await env.post(0, [new, cost, combine])

    # a cost job ahead of a NEW on its slot holds nothing back
    cost_ahead = env.descriptor(op=job.COSTS, slot=9, code=1, rv=0, e_bits=700)
    behind = env.descriptor(slot=9)
    env.load_cycles[cost_ahead.tag] = 1500
    env.load_cycles[behind.tag] = 40
    await ClockCycles(dut.clk, 100)
    await env.post(1, [cost_ahead, behind])
    tags = [d.tag for d in (new, cost, combine, cost_ahead, behind)]
    await wait_tags(env, tags)

    loads = {load["tag"]: load for load in env.loads}
    new_done = loads[new.tag]["cycle"] + 600
    assert loads[cost.tag]["cycle"] < new_done, "the cost job waited for the slot of the NEW"
    assert loads[cost.tag]["costs"] == 1 and loads[new.tag]["costs"] == 0
    assert loads[combine.tag]["cycle"] >= new_done, "the COMBINE did not wait for the NEW"
    assert loads[combine.tag]["cycle"] < loads[cost.tag]["cycle"] + 1500, "the COMBINE waited for the cost job"
    assert loads[combine.tag]["slot_was_valid"], "the COMBINE did not see the slot written by the NEW"
    assert env.load_added[combine.tag] == 1
    assert loads[behind.tag]["cycle"] < loads[cost_ahead.tag]["cycle"] + 1500, "the NEW waited for the cost job"
    assert not env.slot_invalidates, f"slot invalidates {env.slot_invalidates}"
    env.check_once(tags)
    env.check_slot_order()
    env.assert_clean()


@cocotb.test(timeout_time=300_000 * CLK_NS, timeout_unit="ns")
async def cost_traffic(dut):
    """Cost jobs mixed with bit decodes, encodes and refused descriptors on four rings, each completing once."""
    env = Env(dut, seed=31, latency=120)
    env.hist_ready_chance = 0.8
    await env.start(code_names=COST_CODES)
    await env.setup_rings(ring_size=4, cpl_size=3)
    rng = random.Random(37)
    tags = []
    for _ in range(120):
        ring = rng.randrange(4)
        kind = rng.random()
        if kind < 0.35:
            desc = env.descriptor(op=job.DECODE, slot=rng.randrange(4), combine=rng.randrange(2),
                                  code=rng.randrange(2))
        elif kind < 0.7:
            desc = env.descriptor(op=job.COSTS, slot=rng.randrange(4), code=rng.randrange(2), rv=rng.randrange(4),
                                  e_bits=rng.choice((1, 192, 1023, 1024, 1536, rng.randrange(1, 1537))))
        elif kind < 0.85:
            desc = env.descriptor(op=job.ENCODE)
        else:
            desc = env.descriptor(op=job.COSTS, code=rng.choice((0, 1, UNUSED_CODE)), rv=rng.randrange(4),
                                  combine=rng.randrange(2), e_bits=rng.choice((0, 1536, 1537)))
        if desc.op == job.COSTS:
            env.load_cycles[desc.tag] = rng.randrange(20, 400)
        if rng.random() < 0.08:
            env.read_errors.add(desc.in_addr)
        if rng.random() < 0.05:
            env.write_errors.add(desc.out_addr)
        while sum(1 for t in tags if env.posted[t][0] == ring and env.record_of(t) is None) >= 12:
            await ClockCycles(dut.clk, 100)
        env.place(ring, desc)
        tags.append(desc.tag)
        if rng.random() < 0.4:
            await env.publish(ring)
        if rng.random() < 0.2:
            await ClockCycles(dut.clk, rng.randrange(200))
    for ring in range(4):
        await env.publish(ring)
    await env.wait_records(len(tags), limit=250_000)
    await ClockCycles(dut.clk, 200)
    env.check_once(tags)
    env.check_slot_order()
    costs_loaded = sum(1 for load in env.loads if load["costs"])
    assert costs_loaded >= 20, f"only {costs_loaded} cost loads"
    assert await env.lite.read(job.STATUS) == 1
    env.assert_clean()


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def cost_abort_in_each_state(dut):
    """An aborted cost job completes ABORTED with COMBINED 0 in every state and leaves the slot it names alone."""
    env = Env(dut, seed=41, latency=30)
    env.ready_chance = 1.0
    await env.start(code_names=COST_CODES)
    await env.setup_rings()
    overrides = {}

    # slot 12 holds a NEW's LLRs, and every cost job below names it
    written = env.descriptor(slot=12)
    await env.post(0, [written])
    await env.wait_records(1)

    # queued in its ring behind a bit job that waits for a held slot
    holder = env.descriptor(slot=2)
    waiter = env.descriptor(slot=2, combine=1)
    queued = env.descriptor(op=job.COSTS, slot=12, rv=0)
    env.load_cycles[holder.tag] = 600
    await env.post(0, [holder, waiter, queued])
    await ClockCycles(dut.clk, 200)
    await env.abort(queued.tag)
    overrides[queued.tag] = ABORTED_RECORD
    await env.wait_records(4)
    assert not any(load["tag"] == queued.tag for load in env.loads), "the queued cost job was loaded"

    # during the cost fetch, early and just before its end
    for delay in (150, 495):
        fetching = env.descriptor(op=job.COSTS, slot=12, rv=0)
        env.load_cycles[fetching.tag] = 500
        await env.post(1, [fetching])
        while not any(load["tag"] == fetching.tag for load in env.loads):
            await ClockCycles(dut.clk, 1)
        start = next(load["cycle"] for load in env.loads if load["tag"] == fetching.tag)
        await ClockCycles(dut.clk, max(0, start + delay - cycle_now()))
        await env.abort(fetching.tag)
        overrides[fetching.tag] = ABORTED_RECORD
        await wait_tags(env, [fetching.tag])
        # the late abort may land after the load has answered, and then the decoder side takes it
        job_id = next(load["job"] for load in env.loads if load["tag"] == fetching.tag)
        if delay == 150:
            assert any(j == job_id for _, j in env.load_aborts), "no load abort for the fetch"

    # waiting for a decoder slot frees its context
    env.dec_stall = True
    waiting = env.descriptor(op=job.COSTS, slot=12, rv=0)
    await env.post(2, [waiting])
    while not any(load["tag"] == waiting.tag for load in env.loads):
        await ClockCycles(dut.clk, 10)
    await ClockCycles(dut.clk, 200)
    await env.abort(waiting.tag)
    overrides[waiting.tag] = ABORTED_RECORD
    await wait_tags(env, [waiting.tag])
    env.dec_stall = False
    assert not any(req["tag"] == waiting.tag for req in env.dec_requests)

    # in a decoder slot
    decoding = env.descriptor(op=job.COSTS, slot=12, rv=0)
    env.dec_cycles[decoding.tag] = 600
    await env.post(2, [decoding])
    while not any(req["tag"] == decoding.tag for req in env.dec_requests):
        await ClockCycles(dut.clk, 10)
    await ClockCycles(dut.clk, 50)
    await env.abort(decoding.tag)
    overrides[decoding.tag] = ABORTED_RECORD
    await wait_tags(env, [decoding.tag])
    job_id = next(load["job"] for load in env.loads if load["tag"] == decoding.tag)
    assert any(j == job_id for _, j in env.dec_aborts), "no decoder abort"

    # the contexts all came back: three cost jobs and a COMBINE onto slot 12 still run
    after = [env.descriptor(op=job.COSTS, slot=12, rv=0) for _ in range(3)] + [env.descriptor(slot=12, combine=1)]
    await env.post(3, after)
    await wait_tags(env, [d.tag for d in after])

    tags = [d.tag for d in [written, holder, waiter, queued, waiting, decoding] + after] + list(overrides)
    env.check_once(sorted(set(tags)), overrides)
    assert not any(slot == 12 for _, slot in env.slot_invalidates), "an aborted cost job cleared slot 12"
    assert env.slot_valid >> 12 & 1
    assert env.load_added[after[-1].tag] == 1, "the COMBINE did not find slot 12 valid"
    env.check_slot_order()
    env.assert_clean()


def with_offset(code, offset):
    data = code.to_dict()
    data["offset"] = offset
    return codes.Code.from_dict(data)


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def per_code_offset(dut):
    """A decode takes its code's OFFSET when OFFSET_EN is set and CNP_OFFSET otherwise, as the
    registers are when its descriptor is read."""
    env = Env(dut, seed=17, latency=40)
    await env.start(code_names=())
    table = [codes.load("n192_r12"), codes.load("t_n192_r12"), codes.load("t_n384_r56_w3"),
             with_offset(codes.load("n192_r12"), 0), with_offset(codes.load("t_n192_r12"), 255)]
    assert [code.offset for code in table[:3]] == [None, None, 2]
    for index, code in enumerate(table):
        await env.load_code(index, code)
    await env.setup_rings()

    tags = []
    offsets = {}
    for cnp_offset in (7, 0, 255, 3):
        await env.lite.write(job.CNP_OFFSET, cnp_offset)
        batch = [env.descriptor(code=index, slot=index) for index in range(len(table))]
        batch.append(env.descriptor(op=job.ENCODE, code=2))
        for desc in batch:
            offsets[desc.tag] = table[desc.code].job_offset(cnp_offset)
        await env.post(cnp_offset % 4, batch)
        tags += [desc.tag for desc in batch]
        await env.wait_records(len(tags))

    decodes = {req["tag"]: req for req in env.dec_requests}
    assert len(decodes) == 4 * len(table), f"{len(decodes)} decode requests"
    for tag, req in decodes.items():
        desc = env.posted[tag][2]
        if req["offset"] != offsets[tag] or req["code"] != desc.code:
            env.fail(f"tag {tag} on code {desc.code}: decode request {req}, expected offset {offsets[tag]}")
    env.check_once(tags)
    env.assert_clean()


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def abort_in_each_state(dut):
    env = Env(dut, seed=13, latency=30)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings()
    overrides = {}

    # queued behind a slot: the NEW takes its turn, clears the slot and a COMBINE behind it acts as NEW
    holder = env.descriptor(slot=2)
    queued = env.descriptor(slot=2)
    combine = env.descriptor(slot=2, combine=1)
    env.load_cycles[holder.tag] = 600
    await env.post(0, [holder, queued, combine])
    await ClockCycles(dut.clk, 200)
    await env.abort(queued.tag)
    overrides[queued.tag] = dict(status=job.ABORTED, combined=0, iterations=0, weight=0)
    await env.wait_records(3)
    loads = {load["tag"]: load for load in env.loads}
    assert queued.tag not in loads
    assert not loads[combine.tag]["slot_was_valid"], "COMBINE behind an aborted NEW saw a valid slot"
    holder_done = loads[holder.tag]["cycle"] + 600
    assert any(slot == 2 and holder_done <= cycle for cycle, slot in env.slot_invalidates)

    # during the LLR fetch, before combining
    fetching = env.descriptor(slot=7)
    env.load_cycles[fetching.tag] = 500
    await env.post(1, [fetching])
    await ClockCycles(dut.clk, 150)
    await env.abort(fetching.tag)
    overrides[fetching.tag] = dict(status=job.ABORTED, combined=0, iterations=0, weight=0)

    # late in the fetch, after combining began
    late = env.descriptor(slot=8)
    env.load_cycles[late.tag] = 160
    await env.post(1, [late])
    await ClockCycles(dut.clk, 120)
    while not any(load["tag"] == late.tag for load in env.loads):
        await ClockCycles(dut.clk, 1)
    start = next(load["cycle"] for load in env.loads if load["tag"] == late.tag)
    await ClockCycles(dut.clk, max(0, start + 155 - cycle_now()))
    await env.abort(late.tag)
    overrides[late.tag] = dict(status=job.ABORTED, combined=1, iterations=0, weight=0)
    await env.wait_records(5)

    # waiting for a decoder slot frees its context
    env.dec_stall = True
    waiting = env.descriptor(slot=9)
    await env.post(2, [waiting])
    while not any(load["tag"] == waiting.tag for load in env.loads):
        await ClockCycles(dut.clk, 10)
    await ClockCycles(dut.clk, 200)
    await env.abort(waiting.tag)
    overrides[waiting.tag] = dict(status=job.ABORTED, combined=1, iterations=0, weight=0)
    await env.wait_records(6)
    env.dec_stall = False
    assert not any(req["tag"] == waiting.tag for req in env.dec_requests)

    # in a decoder slot
    decoding = env.descriptor(slot=10)
    env.dec_cycles[decoding.tag] = 600
    await env.post(2, [decoding])
    while not any(req["tag"] == decoding.tag for req in env.dec_requests):
        await ClockCycles(dut.clk, 10)
    await ClockCycles(dut.clk, 50)
    await env.abort(decoding.tag)
    overrides[decoding.tag] = dict(status=job.ABORTED, combined=1, iterations=0, weight=0)

    # encoding: no effect; and a tag that matches nothing
    encoding = env.descriptor(op=job.ENCODE)
    env.enc_cycles[encoding.tag] = 300
    await env.post(3, [encoding])
    while not any(req["tag"] == encoding.tag for req in env.enc_requests):
        await ClockCycles(dut.clk, 10)
    await env.abort(encoding.tag)
    await env.abort(0xBEEF)
    await env.wait_records(8)

    # an abort that lands before the descriptor is read does not touch it
    later = env.descriptor(slot=11)
    await env.abort(later.tag)
    await env.post(3, [later])
    await env.wait_records(9)

    tags = [d.tag for d in (holder, queued, combine, fetching, late, waiting, decoding, encoding, later)]
    env.check_once(tags, overrides)
    job_of = {load["tag"]: load["job"] for load in env.loads}
    assert any(j == job_of[fetching.tag] for _, j in env.load_aborts)
    assert any(j == job_of[decoding.tag] for _, j in env.dec_aborts)
    assert any(slot == 7 for _, slot in env.slot_invalidates), "aborted NEW fetch did not clear its slot"
    assert not env.slot_valid >> 7 & 1 and env.slot_valid >> 8 & 1
    env.check_slot_order()
    env.assert_clean()


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def flush_racing_dispatch(dut):
    env = Env(dut, seed=17, latency=200)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings(ring_size=5)
    all_tags = []
    flushed = {}
    for delay in (0, 3, 7, 150, 420):
        descs = [env.descriptor(op=job.ENCODE) for _ in range(10)]
        all_tags += [d.tag for d in descs]
        posted_at = cycle_now()
        await env.post(1, descs)
        await ClockCycles(dut.clk, delay)
        before = cycle_now()
        await env.lite.write(job.FLUSH, 0b0010)
        after = cycle_now()
        await env.wait_records(len(all_tags))
        read_at = {}
        for cycle, addr in env.desc_reads:
            read_at.setdefault(addr, []).append(cycle)
        overrides = {}
        for desc in descs:
            ring, index, _ = env.posted[desc.tag]
            cycles = read_at.get(env.desc_addr(ring, index), [])
            record = env.record_of(desc.tag)
            assert record is not None, f"tag {desc.tag} has no single record"
            read = [c for c in cycles if c >= posted_at]
            if record.status == job.FLUSHED:
                overrides[desc.tag] = dict(status=job.FLUSHED, combined=0, iterations=0, weight=0)
                assert all(c >= before for c in read), f"tag {desc.tag} flushed although read before the flush"
            else:
                assert read and read[0] <= after + 2, f"tag {desc.tag} ran although read after the flush"
        assert any(env.record_of(d.tag).status == job.FLUSHED for d in descs) or delay >= 420
        flushed.update(overrides)
        env.check_once(all_tags, flushed)
        assert await env.lite.read(job.RING_TAIL + job.RING_STRIDE) == env.ring_head[1]

    # a disabled ring is flushed too, with the tags read from its descriptors
    await env.lite.write(job.RING_CTRL + 2 * job.RING_STRIDE, 0)
    descs = [env.descriptor(op=job.DECODE, slot=1) for _ in range(5)]
    await env.post(2, descs)
    await ClockCycles(dut.clk, 300)
    assert not any(env.posted_ring_of_addr(addr) == 2 for _, addr in env.desc_reads)
    await env.lite.write(job.FLUSH, 0b0100)
    all_tags += [d.tag for d in descs]
    await env.wait_records(len(all_tags))
    for desc in descs:
        flushed[desc.tag] = dict(status=job.FLUSHED, combined=0, iterations=0, weight=0)
    env.check_once(all_tags, flushed)
    env.assert_clean()


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def descriptor_read_error(dut):
    env = Env(dut, seed=19, latency=100)
    await env.start()
    await env.setup_rings()
    await env.lite.write(job.IRQ_ENABLE, 0b100)
    descs = [env.descriptor(op=job.ENCODE) for _ in range(8)]
    env.desc_errors.add(env.desc_addr(0, 3))
    await env.post(0, descs)
    others = [env.descriptor(op=job.ENCODE) for _ in range(4)]
    await ClockCycles(dut.clk, 400)
    await env.post(1, others)
    await env.wait_records(3 + 1 + 4)
    await ClockCycles(dut.clk, 500)

    # the ring stops behind the error, other rings go on
    assert await env.lite.read(job.RING_CTRL) == 0
    assert await env.lite.read(job.RING_TAIL) == 4
    assert await env.lite.read(job.IRQ_STATUS) & 0b100
    assert dut.irq.value == 1
    error_records = env.records.get((0, 3, 0), [])
    assert len(error_records) == 1 and error_records[0].status == job.DESC_ERR
    for desc in descs[4:]:
        assert env.record_of(desc.tag) is None
        assert not any(req["tag"] == desc.tag for req in env.enc_requests)
    env.check_once([d.tag for d in descs[:3] + others])

    # re-enabling runs the rest exactly once
    await env.lite.write(job.IRQ_STATUS, 0b100)
    await env.lite.write(job.RING_CTRL, 1)
    await env.wait_records(3 + 1 + 4 + 4)
    await ClockCycles(dut.clk, 300)
    del env.posted[descs[3].tag]
    env.check_once([d.tag for d in descs[:3] + descs[4:] + others])
    assert len(env.records.get((0, 3, 0), [])) == 1
    env.assert_clean()


def flushed_fields():
    return dict(status=job.FLUSHED, combined=0, iterations=0, weight=0)


async def wait_ring_disabled(env, ring, limit=5_000):
    for _ in range(limit // 10):
        if await env.lite.read(job.RING_CTRL + ring * job.RING_STRIDE) == 0:
            return
        await ClockCycles(env.dut.clk, 10)
    raise AssertionError(f"ring {ring} still enabled after {limit} cycles")


async def wait_tags(env, tags, limit=10_000):
    """Wait until every tag has a record, and fail the test if one is missing after limit cycles."""
    for _ in range(limit // 50):
        if all(env.records.get(env.posted[tag][:2] + (tag,)) for tag in tags):
            return
        await ClockCycles(env.dut.clk, 50)
    missing = [tag for tag in tags if not env.records.get(env.posted[tag][:2] + (tag,))]
    raise AssertionError(f"no record for tags {missing} after {limit} cycles")


def check_desc_errors(env, ring, indices):
    for index in indices:
        found = env.records.get((ring, index, 0), [])
        if len(found) != 1 or found[0].status != job.DESC_ERR:
            env.fail(f"ring {ring} index {index}: {[r.status for r in found]}, expected one DESC_ERR")


def check_never_ran(env, tags):
    ran = {load["tag"] for load in env.loads} | {req["tag"] for req in env.enc_requests}
    for tag in tags:
        if tag in ran:
            env.fail(f"flushed tag {tag} reached a unit")


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def flush_then_read_error(dut):
    """A read error inside a flushed range rewinds the fetch, and the descriptors read again
    still complete FLUSHED while the ring stays disabled."""
    env = Env(dut, seed=59, latency=200)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings(ring_size=5, enable=(0, 2, 3))
    ring = 1
    expected = []
    flushed = {}

    # The whole range is read before the error comes back, so the flush fetch has ended by then.
    for count, error_index in ((4, 1), (6, 4)):
        first = env.ring_head[ring]
        descs = [env.descriptor(op=job.ENCODE if n % 2 else job.DECODE, slot=n) for n in range(count)]
        await env.post(ring, descs)
        bad = descs[error_index]
        env.desc_errors.add(env.desc_addr(ring, first + error_index))
        await env.lite.write(job.FLUSH, 1 << ring)
        del env.posted[bad.tag]
        good = [d.tag for d in descs if d is not bad]
        for tag in good:
            flushed[tag] = flushed_fields()
        expected += good
        await wait_tags(env, good)
        check_desc_errors(env, ring, [first + error_index])
        assert await env.lite.read(job.RING_CTRL + ring * job.RING_STRIDE) == 0
        assert await env.lite.read(job.RING_TAIL + ring * job.RING_STRIDE) == env.ring_head[ring]
        env.check_once(expected, flushed)
        check_never_ran(env, good)

    # descriptors posted after the FLUSH run once the ring is enabled again
    behind = [env.descriptor(op=job.ENCODE), env.descriptor(slot=9), env.descriptor(op=job.ENCODE)]
    await env.post(ring, behind)
    await ClockCycles(dut.clk, 400)
    assert all(env.record_of(d.tag) is None for d in behind), "a descriptor ran on a disabled ring"
    await env.lite.write(job.RING_CTRL + ring * job.RING_STRIDE, 1)
    expected += [d.tag for d in behind]
    await wait_tags(env, [d.tag for d in behind])
    await ClockCycles(dut.clk, 300)
    env.check_once(expected, flushed)
    assert await env.lite.read(job.RING_TAIL + ring * job.RING_STRIDE) == env.ring_head[ring]
    env.assert_clean()


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def read_error_then_flush(dut):
    """A FLUSH of a ring that a read error paused completes everything up to RING_HEAD as
    FLUSHED, a second read error inside the range included, and later descriptors run after
    the ring is enabled again."""
    env = Env(dut, seed=61, latency=100)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings(ring_size=5)
    ring = 2
    descs = [env.descriptor(op=job.ENCODE if n % 3 else job.DECODE, slot=n) for n in range(8)]
    env.desc_errors.add(env.desc_addr(ring, 3))
    await env.post(ring, descs)
    await wait_ring_disabled(env, ring)
    await ClockCycles(dut.clk, 100)
    await wait_tags(env, [d.tag for d in descs[:3]])
    assert await env.lite.read(job.RING_TAIL + ring * job.RING_STRIDE) == 4
    for desc in descs[4:]:
        assert env.record_of(desc.tag) is None, f"tag {desc.tag} completed behind the read error"

    # More descriptors while paused, then the FLUSH, then more behind it. The read of index 8
    # leaves only after the first reads of the range return, and fails after the last one left.
    paused = [env.descriptor(op=job.ENCODE), env.descriptor(slot=20)]
    env.desc_errors.add(env.desc_addr(ring, 8))
    await env.post(ring, paused)
    await env.lite.write(job.FLUSH, 1 << ring)
    behind = [env.descriptor(op=job.ENCODE), env.descriptor(slot=21), env.descriptor(op=job.ENCODE)]
    await env.post(ring, behind)

    in_range = descs[4:] + paused[1:]
    del env.posted[descs[3].tag]
    del env.posted[paused[0].tag]
    flushed = {d.tag: flushed_fields() for d in in_range}
    await wait_tags(env, [d.tag for d in in_range])
    await ClockCycles(dut.clk, 300)
    check_desc_errors(env, ring, [3, 8])
    check_never_ran(env, [d.tag for d in in_range])
    for desc in behind:
        assert env.record_of(desc.tag) is None, f"tag {desc.tag} ran on a disabled ring"
    assert await env.lite.read(job.RING_TAIL + ring * job.RING_STRIDE) == 10

    await env.lite.write(job.RING_CTRL + ring * job.RING_STRIDE, 1)
    await wait_tags(env, [d.tag for d in behind])
    await ClockCycles(dut.clk, 300)
    env.check_once([d.tag for d in descs[:3] + in_range + behind], flushed)
    check_desc_errors(env, ring, [3, 8])
    assert await env.lite.read(job.RING_TAIL + ring * job.RING_STRIDE) == env.ring_head[ring]
    assert await env.lite.read(job.STATUS) == 1
    env.assert_clean()


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def completion_ring_full(dut):
    env = Env(dut, seed=23, latency=30)
    await env.start()
    await env.setup_rings(cpl_size=2, cpl_enable=False)
    env.consume = False
    descs = [env.descriptor(op=job.ENCODE if i % 2 else job.DECODE, slot=i) for i in range(12)]
    env.cpl_errors.add(CPL_BASE + 16 * 1)
    await env.post(0, descs[:8])
    await env.post(1, descs[8:])
    await ClockCycles(dut.clk, 1000)

    # disabled: nothing is written and the pipeline holds every job
    assert await env.lite.read(job.CPL_HEAD) == 0
    assert await env.lite.read(job.STATUS) == 0
    await env.lite.write(job.CPL_CTRL, 1)
    await ClockCycles(dut.clk, 1000)

    # full at three records, nothing dropped
    assert await env.lite.read(job.CPL_HEAD) == 3
    assert await env.lite.read(job.IRQ_STATUS) & 0b010, "CPL_WRITE_ERR not set"
    env.consume = True
    await env.wait_records(11)
    await ClockCycles(dut.clk, 300)
    lost = [d.tag for d in descs if env.record_of(d.tag) is None]
    assert len(lost) == 1, f"tags without a readable record: {lost}"
    env.check_once([d.tag for d in descs if d.tag not in lost])
    assert await env.lite.read(job.STATUS) == 1
    env.assert_clean()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def slot_invalidate_and_code_invalidate(dut):
    env = Env(dut, seed=29, latency=30)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings()

    # SLOT_INVALIDATE while a job holds the slot waits for the release
    first = env.descriptor(slot=12)
    env.load_cycles[first.tag] = 500
    await env.post(0, [first])
    while not any(load["tag"] == first.tag for load in env.loads):
        await ClockCycles(dut.clk, 5)
    await env.lite.write(job.SLOT_INVALIDATE, 12)
    await env.wait_records(1)
    start = next(load["cycle"] for load in env.loads if load["tag"] == first.tag)
    cycles = [cycle for cycle, slot in env.slot_invalidates if slot == 12]
    assert cycles and cycles[0] >= start + 500
    assert not await env.lite.read(job.SLOT_VALID) >> 12 & 1

    # a free slot is invalidated at once
    second = env.descriptor(slot=13)
    await env.post(0, [second])
    await env.wait_records(2)
    assert await env.lite.read(job.SLOT_VALID) >> 13 & 1
    await env.lite.write(job.SLOT_INVALIDATE, 13)
    await ClockCycles(dut.clk, 5)
    assert not await env.lite.read(job.SLOT_VALID) >> 13 & 1

    # INVALIDATE of a code in use: later descriptors get BAD_CODE, BUSY until the job leaves
    running = env.descriptor(slot=14)
    env.dec_cycles[running.tag] = 800
    await env.post(0, [running])
    while not any(req["tag"] == running.tag for req in env.dec_requests):
        await ClockCycles(dut.clk, 5)
    await env.lite.write(job.CODE_SEL, CODE_INDEX)
    await env.lite.write(job.CODE_CTRL, job.CODE_INVALIDATE)
    env.table.invalidate(CODE_INDEX)
    assert await env.lite.read(job.CODE_STATUS) == 0b10
    refused = env.descriptor(slot=15)
    await env.post(1, [refused])
    await env.wait_records(4)
    assert env.record_of(refused.tag).status == job.BAD_CODE
    assert await env.lite.read(job.CODE_STATUS) == 0
    env.table.valid[CODE_INDEX] = True
    env.check_once([first.tag, second.tag, running.tag])
    env.table.valid[CODE_INDEX] = False
    env.check_once([refused.tag])
    env.assert_clean()


async def timed_accesses(env, accesses):
    """Register accesses offered one after another with BREADY and RREADY held high, each
    ("write", addr, data, wait) or ("read", addr, None, wait), where wait counts the cycles after
    the access before was taken. Returns the cycle in which each access was taken (for a write,
    the later of AW and W) and the read data in order."""
    dut = env.dut
    taken = []
    data = []
    reads = sum(kind == "read" for kind, *_ in accesses)

    async def collect():
        while True:
            await FallingEdge(dut.clk)
            if dut.s_axil_rvalid.value == 1:
                data.append(int(dut.s_axil_rdata.value))

    async with env.lite.lock:
        await FallingEdge(dut.clk)
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        collector = cocotb.start_soon(collect())
        for kind, addr, value, wait in accesses:
            for _ in range(wait):
                await FallingEdge(dut.clk)
            if kind == "write":
                dut.s_axil_awaddr.value = addr
                dut.s_axil_wdata.value = value
                dut.s_axil_wstrb.value = 0xF
                pending = {"aw": dut.s_axil_awready, "w": dut.s_axil_wready}
            else:
                dut.s_axil_araddr.value = addr
                pending = {"ar": dut.s_axil_arready}
            for name in pending:
                getattr(dut, f"s_axil_{name}valid").value = 1
            while pending:
                fired = {name for name, ready in pending.items() if ready.value == 1}
                if fired == set(pending):
                    taken.append(cycle_now())
                await FallingEdge(dut.clk)
                for name in fired:
                    getattr(dut, f"s_axil_{name}valid").value = 0
                    del pending[name]
        for _ in range(40):
            if len(data) >= reads:
                break
            await FallingEdge(dut.clk)
        await ClockCycles(dut.clk, 20)
        await FallingEdge(dut.clk)
        collector.cancel()
        dut.s_axil_bready.value = 0
        dut.s_axil_rready.value = 0
    assert len(data) == reads, f"{len(data)} of {reads} reads answered"
    return taken, data


# A SLOT_INVALIDATE whose AW and W are taken in cycle a reaches the job table in cycle a + 2,
# and a job picked for dispatch in that cycle offers its load request two cycles later. A write
# taken 4 cycles before the load request, or later, is applied after the load.
INVALIDATE_LEAD = 4


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def slot_invalidate_at_dispatch(dut):
    """SLOT_INVALIDATE in each cycle around the dispatch of a COMBINE on a valid slot. A write that
    reaches the job table before the job is picked goes out first, so the COMBINE acts as NEW and
    the slot is valid afterwards. From the cycle of the pick on, the invalidate waits until the
    load releases the slot, so the COMBINE adds onto the slot and the slot is invalid afterwards."""
    env = Env(dut, seed=73, latency=10)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings()
    slot = 1
    ring = 0
    head_register = job.RING_HEAD + ring * job.RING_STRIDE
    tags = []

    async def make_slot_valid():
        new = env.descriptor(slot=slot)
        env.load_cycles[new.tag] = 20
        env.dec_cycles[new.tag] = 30
        await env.post(ring, [new])
        await wait_tags(env, [new.tag])
        tags.append(new.tag)
        assert env.slot_valid >> slot & 1, f"slot {slot} not valid after tag {new.tag}"

    def place_combine():
        combine = env.descriptor(slot=slot, combine=1)
        env.load_cycles[combine.tag] = 20
        env.dec_cycles[combine.tag] = 30
        env.place(ring, combine)
        tags.append(combine.tag)
        return combine

    def load_of(desc):
        return next(load for load in env.loads if load["tag"] == desc.tag)

    # distance from the RING_HEAD write to the COMBINE's load request, with no invalidate
    await make_slot_valid()
    combine = place_combine()
    (head_at,), _ = await timed_accesses(env, [("write", head_register, env.ring_head[ring], 0)])
    await wait_tags(env, [combine.tag])
    distance = load_of(combine)["cycle"] - head_at
    assert env.load_added[combine.tag] == 1, "the COMBINE did not add onto the valid slot"

    # one write in each cycle from 8 cycles before the load request to 3 after it
    outcomes = {}
    for offset in range(-8, 4):
        await make_slot_valid()
        combine = place_combine()
        before = len(env.slot_invalidates)
        (_, invalidate_at), _ = await timed_accesses(env, [
            ("write", head_register, env.ring_head[ring], 0),
            ("write", job.SLOT_INVALIDATE, slot, distance + offset - 1),
        ])
        await wait_tags(env, [combine.tag])
        await ClockCycles(dut.clk, 20)

        load_at = load_of(combine)["cycle"]
        released = load_at + env.load_cycles[combine.tag]
        sent = [cycle for cycle, inv in env.slot_invalidates[before:] if inv == slot]
        added = env.load_added[combine.tag]
        valid = env.slot_valid >> slot & 1
        late = invalidate_at >= load_at - INVALIDATE_LEAD
        outcomes[invalidate_at - load_at] = "after the load" if added else "before the load"
        where = f"SLOT_INVALIDATE taken at {invalidate_at}, load request at {load_at}"
        if len(sent) != 1:
            env.fail(f"{where}: invalidates sent at {sent}, expected one")
        elif late and not (added and not valid and sent[0] >= released):
            env.fail(f"{where}: invalidate sent at {sent[0]}, added {added}, slot valid {valid}, "
                     f"expected it after the load ends at {released}")
        elif not late and not (not added and valid and sent[0] <= load_at):
            env.fail(f"{where}: invalidate sent at {sent[0]}, added {added}, slot valid {valid}, "
                     f"expected it before the load")

    # A write taken one cycle before that delays the pick by a cycle, so no write lands 5 cycles
    # before its load request.
    dut._log.info("outcome by cycle of the write from the load request: %s", outcomes)
    assert -INVALIDATE_LEAD in outcomes and min(outcomes) < -INVALIDATE_LEAD < max(outcomes), \
        f"the writes missed the pick: {outcomes}"
    env.check_once(tags)
    env.assert_clean()


@cocotb.test(timeout_time=120_000 * CLK_NS, timeout_unit="ns")
async def code_invalidate_at_arrival(dut):
    """INVALIDATE of a code in each cycle around the arrival of a decode descriptor on it, with a
    CODE_STATUS read right behind the write. A descriptor checked before the INVALIDATE completes
    OK, and since its job is then in the block the read must show BUSY. One checked after it
    completes BAD_CODE, and the read shows 0."""
    env = Env(dut, seed=79, latency=10)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings()
    code = codes.load("n192_r12")
    ring = 0
    head_register = job.RING_HEAD + ring * job.RING_STRIDE
    overrides = {}
    tags = []

    def place_decode():
        desc = env.descriptor(slot=2)
        env.load_cycles[desc.tag] = 200
        env.place(ring, desc)
        tags.append(desc.tag)
        return desc

    def arrival_of(desc):
        _, index, _ = env.posted[desc.tag]
        addr = env.desc_addr(ring, index)
        return next(cycle for cycle, at in reversed(env.desc_arrivals) if at == addr)

    # distance from the RING_HEAD write to the descriptor's last beat
    desc = place_decode()
    (head_at,), _ = await timed_accesses(env, [("write", head_register, env.ring_head[ring], 0)])
    await wait_tags(env, [desc.tag])
    distance = arrival_of(desc) - head_at

    outcomes = {}
    for offset in range(-4, 3):
        await env.lite.write(job.CODE_SEL, CODE_INDEX)
        desc = place_decode()
        (_, invalidate_at, _), (status,) = await timed_accesses(env, [
            ("write", head_register, env.ring_head[ring], 0),
            ("write", job.CODE_CTRL, job.CODE_INVALIDATE, distance + offset - 1),
            ("read", job.CODE_STATUS, None, 0),
        ])
        await wait_tags(env, [desc.tag])
        record = env.record_of(desc.tag)
        outcomes[invalidate_at - arrival_of(desc)] = (record.status, status)
        where = f"INVALIDATE taken at {invalidate_at}, descriptor's last beat at {arrival_of(desc)}"
        if record.status == job.BAD_CODE:
            overrides[desc.tag] = dict(status=job.BAD_CODE, combined=0, iterations=0, weight=0)
            if status != 0:
                env.fail(f"{where}: BAD_CODE, CODE_STATUS {status:#x} behind the write, expected 0")
        elif status != 0b10:
            env.fail(f"{where}: status {record.status}, CODE_STATUS {status:#x} behind the write, expected BUSY")
        assert await env.lite.read(job.CODE_STATUS) == 0, "code still BUSY after its job left"
        await env.load_code(CODE_INDEX, code)

    dut._log.info("record status and CODE_STATUS by cycle of the write from the last beat: %s", outcomes)
    assert {job.OK, job.BAD_CODE} <= {record for record, _ in outcomes.values()}, \
        f"the writes missed the descriptor check: {outcomes}"
    env.check_once(tags, overrides)
    env.assert_clean()


@cocotb.test(timeout_time=80_000 * CLK_NS, timeout_unit="ns")
async def reset_in_traffic(dut):
    env = Env(dut, seed=31, latency=50)
    await env.start()
    await env.setup_rings()
    await env.post(0, [env.descriptor(slot=s) for s in range(6)])
    await env.post(1, [env.descriptor(op=job.ENCODE) for _ in range(6)])
    await ClockCycles(dut.clk, 300)
    env.consume = False
    async with env.lite.lock:
        await FallingEdge(dut.clk)

        # reset with work in every stage; nothing is offered while reset is low
        dut.rst_n.value = 0
        env.epoch += 1
        for _ in range(4):
            await FallingEdge(dut.clk)
            for name in ("desc_rd_req_valid", "cpl_wr_req_valid", "cpl_wr_data_valid", "load_req_valid",
                         "dec_req_valid", "enc_req_valid", "s_axil_awready", "s_axil_arready"):
                assert getattr(dut, name).value == 0, name
            assert SLOT_INV.unpack(dut.slot_inv.value)["valid"] == 0
        env.slot_valid = 0
        env.ctx_owner = {}
        env.desc_outstanding = 0
        env.cpl_outstanding = 0
        env.desc_reads = []
        env.loads = []
        env.records = {}
        env.record_order = []
        env.posted = {}
        env.table = job.CodeTable()
        dut.rst_n.value = 1

    # registers read their reset values from the first access on
    assert await env.lite.read(job.STATUS) == 1
    for ring in range(4):
        assert await env.lite.read(job.RING_CTRL + ring * job.RING_STRIDE) == 0
        assert await env.lite.read(job.RING_TAIL + ring * job.RING_STRIDE) == 0
    assert await env.lite.read(job.CPL_HEAD) == 0
    assert await env.lite.read(job.CODE_VALID) == 0
    assert await env.lite.read(job.SLOT_VALID) == 0

    # and the block runs new work
    await ClockCycles(dut.clk, 800)
    await env.load_code(CODE_INDEX, codes.load("n192_r12"))
    await env.setup_rings()
    env.consume = True
    descs = [env.descriptor(slot=s) for s in range(4)] + [env.descriptor(op=job.ENCODE) for _ in range(4)]
    await env.post(2, descs)
    await env.wait_records(8)
    env.check_once([d.tag for d in descs])
    env.assert_clean()


def events_of(env, tags):
    found = []
    for tag in tags:
        ring, index, _ = env.posted[tag]
        found += [take["event"] for take in env.takes.get((ring, index, tag), []) if take["event"] is not None]
    return found


@cocotb.test(timeout_time=120_000 * CLK_NS, timeout_unit="ns")
async def hist_events(dut):
    """A histogram event for every OK or DECODE_FAIL decode record, with its code, iterations and
    load kind, and none for any other record, while hist_event_ready drops at random."""
    env = Env(dut, seed=67, latency=40)
    env.hist_ready_chance = 0.6
    await env.start()
    await env.load_code(9, codes.load("n288_r23"))
    await env.setup_rings(enable=(0, 1, 2))
    overrides = {}

    # decodes on two codes, every third one failing
    decodes = [env.descriptor(slot=n, code=(0, 9, 9)[n % 3]) for n in range(12)]
    await env.post(0, decodes)
    tags = [d.tag for d in decodes]

    # records that are not counted
    encode = env.descriptor(op=job.ENCODE)
    bad_desc = env.descriptor(e_bits=0)
    bad_code = env.descriptor(code=UNUSED_CODE)
    read_error = env.descriptor(slot=12)
    env.read_errors.add(read_error.in_addr)
    write_error = env.descriptor(slot=13)
    env.write_errors.add(write_error.out_addr)
    holder = env.descriptor(slot=20)
    aborted = env.descriptor(slot=20)
    env.load_cycles[holder.tag] = 600
    others = [encode, bad_desc, bad_code, read_error, write_error, holder, aborted]
    await env.post(1, others)
    waiting_addr = env.desc_addr(1, env.posted[aborted.tag][1])
    while not (any(load["tag"] == holder.tag for load in env.loads) and
               any(addr == waiting_addr for _, addr in env.desc_arrivals)):
        await ClockCycles(dut.clk, 10)
    await ClockCycles(dut.clk, 20)
    await env.abort(aborted.tag)
    overrides[aborted.tag] = dict(status=job.ABORTED, combined=0, iterations=0, weight=0)
    tags += [d.tag for d in others]

    flushed = [env.descriptor(slot=n) for n in (14, 15)]
    await env.post(3, flushed)
    await env.lite.write(job.FLUSH, 0b1000)
    for desc in flushed:
        overrides[desc.tag] = dict(status=job.FLUSHED, combined=0, iterations=0, weight=0)
    tags += [d.tag for d in flushed]

    desc_error = env.descriptor(slot=16)
    env.desc_errors.add(env.desc_addr(2, env.ring_head[2]))
    await env.post(2, [desc_error])
    del env.posted[desc_error.tag]
    await wait_tags(env, tags, limit=30_000)
    error_takes = env.takes.get((2, 0, 0), [])
    assert len(error_takes) == 1 and error_takes[0]["event"] is None, f"DESC_ERR record started as {error_takes}"

    # the load's kind: a NEW copies, a COMBINE on a valid slot adds, one on an invalidated slot copies
    first = env.descriptor(slot=10)
    second = env.descriptor(slot=10, combine=1)
    await env.post(1, [first, second])
    await wait_tags(env, [first.tag, second.tag])
    await env.lite.write(job.SLOT_INVALIDATE, 10)
    third = env.descriptor(slot=10, combine=1)
    await env.post(1, [third])
    await wait_tags(env, [third.tag])
    kinds = [env.load_added[d.tag] for d in (first, second, third)]
    assert kinds == [0, 1, 0], f"loads added {kinds}"
    tags += [first.tag, second.tag, third.tag]
    assert [event["added"] for event in events_of(env, [first.tag, second.tag, third.tag])] == [0, 1, 0]

    # a record whose write fails keeps its event
    await ClockCycles(dut.clk, 300)
    head = await env.lite.read(job.CPL_HEAD)
    env.cpl_errors.add(CPL_BASE + 16 * head)
    lost = env.descriptor(slot=17, code=9)
    await env.post(0, [lost])
    for _ in range(200):
        if await env.lite.read(job.IRQ_STATUS) & 0b010:
            break
        await ClockCycles(dut.clk, 20)
    assert await env.lite.read(job.IRQ_STATUS) & 0b010, "CPL_WRITE_ERR not set"
    status, iters, _ = decode_result(lost.tag)
    assert events_of(env, [lost.tag]) == [dict(code=9, fail=int(status == job.DECODE_FAIL), iters=iters, added=0)]

    await ClockCycles(dut.clk, 300)
    env.check_once(tags, overrides)
    counted = events_of(env, tags)
    fails = [event for event in counted if event["fail"]]
    env.assert_clean()
    assert len(counted) == 16 and len(fails) == 4, f"{len(counted)} events, {len(fails)} failures"
    assert {event["code"] for event in fails} == {0, 9}
    env.assert_clean()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def hist_ready_holds_records(dut):
    """No record of any kind starts while hist_event_ready is low, and the waiting records start
    once it rises, each decode with its event."""
    env = Env(dut, seed=71, latency=30)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings()
    env.hist_hold = True
    descs = [env.descriptor(slot=4), env.descriptor(op=job.ENCODE), env.descriptor(slot=5)]
    tags = [d.tag for d in descs]
    await env.post(0, descs)
    for _ in range(400):
        if bin(int(dut.u_jobq.done_mask.value)).count("1") == len(descs):
            break
        await ClockCycles(dut.clk, 10)
    else:
        raise AssertionError("jobs not done")
    await ClockCycles(dut.clk, 200)
    assert not env.takes, f"records started while held: {env.takes}"
    assert await env.lite.read(job.CPL_HEAD) == 0

    released = cycle_now()
    env.hist_hold = False
    await wait_tags(env, tags)
    for tag in tags:
        ring, index, _ = env.posted[tag]
        assert env.takes[(ring, index, tag)][0]["cycle"] >= released
    env.check_once(tags)
    assert len(events_of(env, tags)) == 2
    env.assert_clean()


def run(testcase=None, sim=None, name="default", seed=41):
    kl_sim.run_cocotb(
        toplevel="tb_kl_jobq",
        sources=SOURCES,
        test_module="test_kl_jobq",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=seed,
        testcase=testcase,
        sim=sim,
        random_module="tb_kl_jobq",
        timeout_s=1200,
    )
    # assertion messages do not always end the simulator with an error code
    log = BUILD / name / kl_sim._sim_name(sim) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines()
              if line.lstrip().startswith(("ERROR", "%Error"))]
    assert not errors, "\n".join(errors[:10])


@pytest.mark.unit
def test_kl_jobq():
    run()


@pytest.mark.unit
def test_kl_jobq_verilator():
    run(sim="verilator", name="verilator")
