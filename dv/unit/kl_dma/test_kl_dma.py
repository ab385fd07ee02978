# Testbench of kl_dma against an AxiRam with latency, backpressure and error regions
import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock as ClockDriver
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer
from cocotbext.axi import AxiResp

import kl_sim
from dma_memory import BEAT, PAGE, Clock, DmaMemory

CLK_NS = 10
CLIENTS = 3
JOB_BITS = 3
LEN_BITS = 17
REQ_BITS = 64 + LEN_BITS + JOB_BITS
RDATA_BITS = 128 + 5 + 1 + 1 + JOB_BITS
WDATA_BITS = 128 + 1
WRSP_BITS = JOB_BITS + 1
MAX_READS = 8
MAX_WRITES = 4
# no client beat or response for this long while a client still waits is a hang
STALL_CYCLES = 5000

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_dma"
SOURCES = ["rtl/kl_dma.f"]

READ_BASE = 0x0001_0000
READ_SIZE = 0x0004_0000
WRITE_BASE = 0x0010_0000
FILL = 0xA5


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def pack_req(addr, length, job):
    return (addr << (LEN_BITS + JOB_BITS)) | (length << JOB_BITS) | job


def unpack_rdata(value):
    return {
        "job": value & 0x7,
        "err": (value >> 3) & 1,
        "last": (value >> 4) & 1,
        "count": (value >> 5) & 0x1F,
        "data": (value >> 10).to_bytes(16, "little"),
    }


def unpack_wrsp(value):
    return {"err": value & 1, "job": value >> 1}


def beats(length):
    return (length + BEAT - 1) // BEAT


def span_overlaps(addr, length, regions):
    low = addr // BEAT * BEAT
    high = (addr + length + BEAT - 1) // BEAT * BEAT
    return any(low < top and bottom < high for bottom, top, _ in regions)


class Vector:
    """A packed per-client port driven by several coroutines."""

    def __init__(self, signal, width):
        self.signal = signal
        self.width = width
        self.values = [0] * CLIENTS
        self.write()

    def write(self):
        self.signal.value = sum(value << (self.width * client) for client, value in enumerate(self.values))

    def set(self, client, value):
        self.values[client] = value
        self.write()

    def clear(self):
        self.values = [0] * CLIENTS
        self.write()


def field(signal, client, width):
    return (int(signal.value) >> (client * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.clock = Clock(dut.clk)
        self.mem = DmaMemory(dut, self.clock, rng.random(), MAX_READS, MAX_WRITES)
        self.rd_req = Vector(dut.rd_req, REQ_BITS)
        self.rd_req_valid = Vector(dut.rd_req_valid, 1)
        self.rd_data_ready = Vector(dut.rd_data_ready, 1)
        self.wr_req = Vector(dut.wr_req, REQ_BITS)
        self.wr_req_valid = Vector(dut.wr_req_valid, 1)
        self.wr_data = Vector(dut.wr_data, WDATA_BITS)
        self.wr_data_valid = Vector(dut.wr_data_valid, 1)
        self.wr_rsp_ready = Vector(dut.wr_rsp_ready, 1)
        dut.abort.value = 0
        self.stall = 0.0
        self.tasks = []
        self.failures = []
        self.read_done = [[] for _ in range(CLIENTS)]
        self.write_done = [[] for _ in range(CLIENTS)]
        self.progress = 0
        cocotb.start_soon(self.watch_progress())

    async def watch_progress(self):
        while True:
            await FallingEdge(self.dut.clk)
            waiting = any(not task.done() for task in self.tasks)
            if not waiting:
                self.progress = self.clock.now
            elif self.clock.now - self.progress > STALL_CYCLES:
                raise AssertionError(f"cycle {self.clock.now}: no client beat or response for {STALL_CYCLES} cycles")

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for vector in (self.rd_req_valid, self.rd_data_ready, self.wr_req_valid, self.wr_data_valid, self.wr_rsp_ready):
            vector.clear()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def fill_read_area(self):
        data = bytes(self.rng.randrange(256) for _ in range(READ_SIZE))
        self.mem.write(READ_BASE, data)

    def start(self, coroutine):
        task = cocotb.start_soon(coroutine)
        self.tasks.append(task)
        return task

    def stop_all(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()
        self.tasks = []

    def check(self, condition, message):
        if not condition:
            self.failures.append(message)

    # read client: requests go in one coroutine, beats come back in another
    async def read_requests(self, client, requests, expected, gaps=3):
        dut = self.dut
        for addr, length, job, err in requests:
            self.rd_req.set(client, pack_req(addr, length, job))
            self.rd_req_valid.set(client, 1)
            while not field(dut.rd_req_ready, client, 1):
                await FallingEdge(dut.clk)
            expected.append((addr, length, job, err))
            await FallingEdge(dut.clk)
            self.rd_req_valid.set(client, 0)
            for _ in range(self.rng.randrange(gaps)):
                await FallingEdge(dut.clk)
        self.rd_req_valid.set(client, 0)

    async def read_beats(self, client, expected, count):
        dut = self.dut
        finished = 0
        beat = 0
        while finished < count:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() >= self.stall)
            self.rd_data_ready.set(client, ready)
            if not (ready and field(dut.rd_data_valid, client, 1)):
                continue
            got = unpack_rdata(field(dut.rd_data, client, RDATA_BITS))
            self.progress = self.clock.now
            if not expected:
                self.failures.append(f"read client {client}: beat with no request outstanding")
                return
            addr, length, job, err = expected[0]
            where = f"read client {client} request {finished} ({addr:#x}, {length}) beat {beat}"
            self.check(got["job"] == job, f"{where}: job {got['job']}, expected {job}")
            if got["err"]:
                self.check(err, f"{where}: unexpected err beat")
                self.check(got["last"] == 1, f"{where}: err beat without last")
                expected.pop(0)
                self.read_done[client].append((addr, length, job, "err", beat))
                finished += 1
                beat = 0
                continue
            total = beats(length)
            last = beat == total - 1
            count_expected = length - BEAT * beat if last else BEAT
            self.check(got["last"] == int(last), f"{where}: last {got['last']}, expected {int(last)}")
            self.check(got["count"] == count_expected, f"{where}: count {got['count']}, expected {count_expected}")
            start = addr + BEAT * beat
            want = self.mem.read(start, count_expected)
            self.check(got["data"][:count_expected] == want, f"{where}: data {got['data'].hex()} expected {want.hex()}")
            beat += 1
            if last or beat > total:
                self.check(not err, f"{where}: stream ended without the expected err beat")
                expected.pop(0)
                self.read_done[client].append((addr, length, job, "ok", beat))
                finished += 1
                beat = 0
        await FallingEdge(dut.clk)
        self.rd_data_ready.set(client, 0)

    # write client: request, then its beats, and responses in a third coroutine
    async def write_requests(self, client, requests, expected):
        dut = self.dut
        for addr, length, job, payload, err in requests:
            self.wr_req.set(client, pack_req(addr, length, job))
            self.wr_req_valid.set(client, 1)
            while not field(dut.wr_req_ready, client, 1):
                await FallingEdge(dut.clk)
            expected.append((addr, length, job, payload, err))
            await FallingEdge(dut.clk)
            self.wr_req_valid.set(client, 0)
            total = beats(length)
            for index in range(total):
                chunk = payload[BEAT * index : BEAT * index + BEAT].ljust(BEAT, b"\0")
                value = (int.from_bytes(chunk, "little") << 1) | int(index == total - 1)
                while self.rng.random() < self.stall:
                    self.wr_data_valid.set(client, 0)
                    await FallingEdge(dut.clk)
                self.wr_data.set(client, value)
                self.wr_data_valid.set(client, 1)
                while not field(dut.wr_data_ready, client, 1):
                    await FallingEdge(dut.clk)
                self.progress = self.clock.now
                await FallingEdge(dut.clk)
                self.wr_data_valid.set(client, 0)
        self.wr_req_valid.set(client, 0)

    async def write_responses(self, client, expected, count):
        dut = self.dut
        finished = 0
        while finished < count:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() >= self.stall)
            self.wr_rsp_ready.set(client, ready)
            if not (ready and field(dut.wr_rsp_valid, client, 1)):
                continue
            got = unpack_wrsp(field(dut.wr_rsp, client, WRSP_BITS))
            self.progress = self.clock.now
            if not expected:
                self.failures.append(f"write client {client}: response with no request outstanding")
                return
            addr, length, job, payload, err = expected.pop(0)
            where = f"write client {client} request {finished} ({addr:#x}, {length})"
            self.check(got["job"] == job, f"{where}: job {got['job']}, expected {job}")
            self.check(got["err"] == int(err), f"{where}: err {got['err']}, expected {int(err)}")
            if not err:
                stored = self.mem.read(addr, length)
                self.check(stored == payload, f"{where}: memory differs at byte {first_difference(stored, payload)}")
            self.write_done[client].append((addr, length, job, got["err"]))
            finished += 1
        await FallingEdge(dut.clk)
        self.wr_rsp_ready.set(client, 0)

    def run_reads(self, client, requests, gaps=3):
        expected = []
        self.start(self.read_requests(client, requests, expected, gaps))
        return self.start(self.read_beats(client, expected, len(requests)))

    def run_writes(self, client, requests):
        expected = []
        self.start(self.write_requests(client, requests, expected))
        return self.start(self.write_responses(client, expected, len(requests)))

    async def wait_idle(self, limit=2000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not int(self.dut.busy.value):
                return True
        return False

    def report(self):
        problems = self.failures + self.mem.monitor.errors
        assert not problems, f"{len(problems)} problems, first ones:\n  " + "\n  ".join(problems[:12])


def first_difference(left, right):
    for index, (a, b) in enumerate(zip(left, right)):
        if a != b:
            return index
    return min(len(left), len(right))


def random_read(rng, job, error_regions=(), near_page=0.3):
    length = rng.randrange(1, 4001)
    if rng.random() < near_page:
        page = READ_BASE + PAGE * rng.randrange(1, READ_SIZE // PAGE - 2)
        addr = page - rng.randrange(1, min(length, 200) + 1)
    else:
        addr = READ_BASE + rng.randrange(READ_SIZE - length)
    return addr, length, job, span_overlaps(addr, length, error_regions)


class WriteArea:
    """Hands out disjoint write targets with random gaps and alignment."""

    def __init__(self, rng, base):
        self.rng = rng
        self.next = base

    def take(self, length, cross_page=False):
        addr = self.next + self.rng.randrange(1, 64)
        if cross_page:
            page = (addr // PAGE + 1) * PAGE
            addr = page - self.rng.randrange(1, min(length, 100) + 1)
        self.next = addr + length
        return addr


def random_write(rng, area, job, error_regions=()):
    length = rng.randrange(1, 4001)
    addr = area.take(length, cross_page=rng.random() < 0.3)
    payload = bytes(rng.randrange(256) for _ in range(length))
    return addr, length, job, payload, span_overlaps(addr, length, error_regions)


INPUTS = (
    "rd_req", "rd_req_valid", "rd_data_ready", "wr_req", "wr_req_valid", "wr_data", "wr_data_valid",
    "wr_rsp_ready", "abort", "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_arready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
)


async def setup(dut, rng):
    # Verilator takes its first edge from the random start level of clk in its first
    # evaluation, so the clock, reset and every input are written without delay here,
    # before that evaluation, and reset then falls before the first rising edge.
    dut.clk.value = Immediate(0)
    dut.rst_n.value = Immediate(1)
    for name in INPUTS:
        getattr(dut, name).value = Immediate(0)
    await Timer(1, "ns")
    dut.rst_n.value = 0
    await Timer(1, "ns")
    cocotb.start_soon(ClockDriver(dut.clk, CLK_NS, unit="ns").start(start_high=False))
    bench = Bench(dut, rng)
    await bench.reset()
    return bench


def check_untouched(bench, base, end, written):
    covered = bytearray(end - base)
    for addr, length in written:
        covered[addr - base : addr - base + length] = b"\1" * length
    data = bench.mem.read(base, end - base)
    for offset in range(end - base):
        if not covered[offset] and data[offset] != FILL:
            bench.failures.append(f"byte {base + offset:#x} outside every write was changed")
            return


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def random_traffic(dut):
    """Every client at once, random alignment and length, backpressure on every channel."""
    rng = random.Random(seed())
    bench = await setup(dut, rng)
    bench.fill_read_area()
    bench.mem.read_latency = 8
    bench.mem.read_jitter = 24
    bench.mem.backpressure(0.3)
    bench.stall = 0.2
    write_base = WRITE_BASE
    write_end = write_base + 0x30000
    bench.mem.write(write_base, bytes([FILL]) * (write_end - write_base))
    area = WriteArea(rng, write_base)

    done = []
    written = []
    for client in range(CLIENTS):
        reads = [random_read(rng, rng.randrange(8)) for _ in range(10)]
        done.append(bench.run_reads(client, reads))
        writes = [random_write(rng, area, rng.randrange(8)) for _ in range(8)]
        written += [(addr, length) for addr, length, *_ in writes]
        done.append(bench.run_writes(client, writes))
    assert area.next < write_end
    for task in done:
        await task
    assert await bench.wait_idle(), "busy stayed high after the traffic"
    check_untouched(bench, write_base, write_end, written)
    bench.report()
    dut._log.info(
        "peak outstanding: %d reads, %d writes", bench.mem.monitor.peak_reads, bench.mem.monitor.peak_writes
    )


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def read_throughput(dut):
    """200-cycle read latency is covered by eight bursts in flight."""
    rng = random.Random(seed() + 1)
    bench = await setup(dut, rng)
    bench.fill_read_area()
    bench.mem.read_latency = 200
    length = 8192
    requests = [(READ_BASE + 0x2000 * index + (7 if index % 2 else 0), length, index, False) for index in range(4)]
    start = bench.clock.now
    await bench.run_reads(1, requests)
    cycles = bench.clock.now - start - bench.mem.read_latency
    total = sum(beats(length) for _ in requests)
    rate = total / cycles
    # a slot turns round in the latency, 16 beats and a few cycles of pipeline
    bound = MAX_READS * 16 / (bench.mem.read_latency + 16 + 8)
    dut._log.info("%d beats in %d cycles after the first latency: %.3f beats per cycle (bound %.3f), peak %d reads",
                  total, cycles, rate, bound, bench.mem.monitor.peak_reads)
    bench.check(bench.mem.monitor.peak_reads == MAX_READS, f"peak of {bench.mem.monitor.peak_reads} reads in flight")
    bench.check(rate >= 0.95 * bound, f"read rate {rate:.3f} beats per cycle, bound {bound:.3f}")
    bench.report()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def write_throughput(dut):
    """A long write streams near one beat per cycle, and short writes are timed for the record."""
    rng = random.Random(seed() + 7)
    bench = await setup(dut, rng)
    length = 8192
    payload = bytes(rng.randrange(256) for _ in range(length))
    start = bench.clock.now
    await bench.run_writes(0, [(WRITE_BASE, length, 0, payload, False)])
    cycles = bench.clock.now - start
    rate = beats(length) / cycles
    dut._log.info("%d-byte write: %d beats in %d cycles, %.3f beats per cycle", length, beats(length), cycles, rate)
    bench.check(rate >= 0.9, f"long write rate {rate:.3f} beats per cycle")

    # one-beat writes give one burst each, so the planner's turn-round shows here
    shorts = [(WRITE_BASE + 0x4000 + 0x40 * index, BEAT, index % 8, bytes([index]) * BEAT, False) for index in range(64)]
    start = bench.clock.now
    await bench.run_writes(0, shorts)
    cycles = bench.clock.now - start
    dut._log.info("%d one-beat writes in %d cycles, %.2f cycles each", len(shorts), cycles, cycles / len(shorts))
    assert await bench.wait_idle(), "busy stayed high after the writes"
    bench.report()


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def read_errors(dut):
    """SLVERR and DECERR inside a request end its stream with err, later requests are clean."""
    rng = random.Random(seed() + 2)
    bench = await setup(dut, rng)
    bench.fill_read_area()
    bench.mem.read_latency = 30
    bench.mem.read_jitter = 10
    bench.mem.backpressure(0.2)
    bench.stall = 0.1
    regions = [
        (READ_BASE + 0x4000, READ_BASE + 0x4010, AxiResp.SLVERR),
        (READ_BASE + 0x9230, READ_BASE + 0x9240, AxiResp.DECERR),
        (READ_BASE + 0xF000, READ_BASE + 0xF800, AxiResp.SLVERR),
    ]
    bench.mem.read_errors = regions
    base = READ_BASE
    plan = [
        (base + 0x4000 - 1500, 3000, 1),  # error in the middle
        (base + 0x1000, 2000, 2),  # clean
        (base + 0x9240 - 3, 700, 3),  # error in the first burst
        (base + 0x9230 - 2000 + 5, 2000, 4),  # error in the last beat
        (base + 0x2001, 3999, 5),  # clean after errors
        (base + 0xF000 - 100, 4000, 6),  # error over many bursts, drained
        (base + 0x3003, 17, 7),  # clean
    ]
    requests = [(addr, length, job, span_overlaps(addr, length, regions)) for addr, length, job in plan]
    assert [err for *_, err in requests] == [True, False, True, True, False, True, False]
    done = [bench.run_reads(1, requests)]
    for client in (0, 2):
        clean = []
        while len(clean) < 8:
            request = random_read(rng, client, regions)
            if not request[3]:
                clean.append(request)
        done.append(bench.run_reads(client, clean))
    for task in done:
        await task
    assert await bench.wait_idle(), "busy stayed high after the errors"
    results = [kind for *_, kind, _ in bench.read_done[1]]
    bench.check(results == ["err", "ok", "err", "err", "ok", "err", "ok"], f"client 1 outcomes {results}")
    bench.report()


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def write_errors(dut):
    """A write burst with SLVERR or DECERR gives an err response for its request only."""
    rng = random.Random(seed() + 3)
    bench = await setup(dut, rng)
    bench.mem.backpressure(0.25)
    bench.stall = 0.1
    area = WriteArea(rng, WRITE_BASE)
    requests = []
    regions = []
    for index in range(10):
        length = rng.randrange(40, 4001)
        addr = area.take(length)
        payload = bytes(rng.randrange(256) for _ in range(length))
        if index % 3 == 1:
            spot = (addr + rng.randrange(length)) // BEAT * BEAT
            regions.append((spot, spot + BEAT, AxiResp.SLVERR if index % 2 else AxiResp.DECERR))
        requests.append((addr, length, index % 8, payload))
    bench.mem.write_errors = regions
    plan = [(addr, length, job, payload, span_overlaps(addr, length, regions)) for addr, length, job, payload in requests]
    assert sum(err for *_, err in plan) == 3
    done = [bench.run_writes(1, plan)]
    for client in (0, 2):
        clean = []
        while len(clean) < 6:
            request = random_write(rng, area, client, regions)
            if not request[4]:
                clean.append(request)
        done.append(bench.run_writes(client, clean))
    for task in done:
        await task
    assert await bench.wait_idle(), "busy stayed high after the errors"
    outcomes = [err for *_, err in bench.write_done[1]]
    bench.check(outcomes == [int(err) for *_, err in plan], f"client 1 responses {outcomes}")
    bench.report()


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def abort_read(dut):
    """An abort stops a long read within its request, and only for that job."""
    rng = random.Random(seed() + 4)
    bench = await setup(dut, rng)
    bench.fill_read_area()
    bench.mem.read_latency = 200
    long_read = (READ_BASE + 0x1003, 60000, 5, True)
    after = (READ_BASE + 0x20, 3000, 5, False)
    task = bench.run_reads(1, [long_read, after])
    other = bench.run_reads(2, [(READ_BASE + 0x8000 + 9, 4000, 3, False), (READ_BASE + 0x9000, 4000, 3, False)])
    for _ in range(120):
        await FallingEdge(dut.clk)
    dut.abort.value = (1 << JOB_BITS) | 5
    await FallingEdge(dut.clk)
    dut.abort.value = (1 << JOB_BITS) | 6
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    await task
    await other
    assert await bench.wait_idle(), "busy stayed high after the abort"
    issued = sum(length for _, burst_id, addr, length in bench.mem.monitor.read_bursts if burst_id == 1)
    full = beats(long_read[1] + 3) + beats(after[1])
    dut._log.info("client 1 read %d of %d beats before the abort took effect", issued, full)
    bench.check(issued < full - 1000, f"{issued} beats read for client 1, the abort did not stop the request")
    outcomes = [kind for *_, kind, _ in bench.read_done[1]]
    bench.check(outcomes == ["err", "ok"], f"client 1 outcomes {outcomes}")
    outcomes = [kind for *_, kind, _ in bench.read_done[2]]
    bench.check(outcomes == ["ok", "ok"], f"client 2 outcomes {outcomes}")
    bench.report()


@cocotb.test(timeout_time=300_000 * CLK_NS, timeout_unit="ns")
async def reset_mid_traffic(dut):
    """Reset with bursts in flight on both sides, then clean traffic."""
    rng = random.Random(seed() + 5)
    bench = await setup(dut, rng)
    bench.fill_read_area()
    bench.mem.read_latency = 40
    bench.mem.backpressure(0.2)
    area = WriteArea(rng, WRITE_BASE)
    for client in range(CLIENTS):
        bench.run_reads(client, [random_read(rng, client) for _ in range(6)])
        bench.run_writes(client, [random_write(rng, area, client) for _ in range(6)])
    for _ in range(400):
        await FallingEdge(dut.clk)
    assert int(dut.busy.value), "nothing in flight when the reset came"
    bench.stop_all()
    await bench.reset(cycles=5)
    bench.check(not int(dut.busy.value), "busy after reset")
    bench.read_done = [[] for _ in range(CLIENTS)]
    bench.write_done = [[] for _ in range(CLIENTS)]
    bench.failures = []
    bench.mem.monitor.errors = []

    write_base = area.next + 0x1000
    write_end = write_base + 0x20000
    bench.mem.write(write_base, bytes([FILL]) * (write_end - write_base))
    area = WriteArea(rng, write_base)
    done = []
    written = []
    for client in range(CLIENTS):
        done.append(bench.run_reads(client, [random_read(rng, client) for _ in range(6)]))
        writes = [random_write(rng, area, client) for _ in range(6)]
        written += [(addr, length) for addr, length, *_ in writes]
        done.append(bench.run_writes(client, writes))
    for task in done:
        await task
    assert await bench.wait_idle(), "busy stayed high after the traffic"
    check_untouched(bench, write_base, write_end, written)
    bench.report()


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def far_addresses(dut):
    """Requests that cross a 64 KB and a 4 GB boundary carry into the high address bits."""
    rng = random.Random(seed() + 6)
    bench = await setup(dut, rng)
    bench.mem.backpressure(0.2)
    for base in (0x1_0000_0000, 0x2_0001_0000):
        bench.mem.write(base - 0x2000, bytes(rng.randrange(256) for _ in range(0x4000)))
    reads = [(0x1_0000_0000 - 1500 + 3, 3000, 1, False), (0x2_0001_0000 - 17, 4000, 2, False)]
    payload = bytes(rng.randrange(256) for _ in range(2500))
    writes = [(0x2_0001_0000 - 1201, 2500, 3, payload, False)]
    done = [bench.run_reads(0, reads), bench.run_writes(2, writes)]
    for task in done:
        await task
    assert await bench.wait_idle(), "busy stayed high after the traffic"
    bench.check([kind for *_, kind, _ in bench.read_done[0]] == ["ok", "ok"], "far reads failed")
    bench.report()


@cocotb.test(timeout_time=20_000 * CLK_NS, timeout_unit="ns")
async def block_carry_after_request(dut):
    """A request that starts just below a 64 KB line right after one far above it.

    The burst that crosses into the next 64 KB takes the carry from a register of the
    request's high address bits, and that register must hold the new request's value
    before the first burst leaves.
    """
    rng = random.Random(seed() + 7)
    bench = await setup(dut, rng)
    bench.mem.write(0x30000, bytes(rng.randrange(256) for _ in range(0x100)))
    bench.mem.write(0xFF00, bytes(rng.randrange(256) for _ in range(0x200)))
    bench.mem.write(0x40000, bytes(rng.randrange(256) for _ in range(0x100)))
    requests = [(0x30000, 64, 1, False), (0xFF00, 512, 2, False)]
    await bench.run_reads(0, requests, gaps=1)
    assert await bench.wait_idle(), "busy stayed high after the reads"
    bursts = [(addr, length) for _, burst_id, addr, length in bench.mem.monitor.read_bursts if burst_id == 0]
    want = [(0x30000, 4), (0xFF00, 16), (0x10000, 16)]
    bench.check(bursts == want, f"read bursts {[(hex(a), n) for a, n in bursts]}, expected {[(hex(a), n) for a, n in want]}")
    outcomes = [kind for *_, kind, _ in bench.read_done[0]]
    bench.check(outcomes == ["ok", "ok"], f"outcomes {outcomes}")
    bench.report()


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def long_reads(dut):
    """Reads of 65,535 to 98,304 bytes at unaligned starts, the lengths of long symbol-cost jobs."""
    rng = random.Random(seed() + 9)
    bench = await setup(dut, rng)
    bench.fill_read_area()
    bench.mem.read_latency = 40
    bench.mem.read_jitter = 16
    bench.mem.backpressure(0.1)
    bench.stall = 0.1
    requests = [
        (READ_BASE + 5, 65535, 1, False),
        (READ_BASE + 0x10000 + 11, 65536, 2, False),
        (READ_BASE + 0x20000 + 15, 65537, 3, False),
        (READ_BASE + 0x8000 + 1, 98304, 4, False),
    ]
    others = [random_read(rng, rng.randrange(8)) for _ in range(12)]
    done = [bench.run_reads(1, requests), bench.run_reads(0, others)]
    for task in done:
        await task
    assert await bench.wait_idle(), "busy stayed high after the reads"
    outcomes = [kind for *_, kind, _ in bench.read_done[1]]
    bench.check(outcomes == ["ok"] * len(requests), f"outcomes {outcomes}")

    # the bursts of client 1 cover each request's beats once, in order
    bursts = [(addr, length) for _, burst_id, addr, length in bench.mem.monitor.read_bursts if burst_id == 1]
    for addr, length, *_ in requests:
        first = addr // BEAT * BEAT
        end = (addr + length + BEAT - 1) // BEAT * BEAT
        while first < end and bursts:
            burst_addr, burst_beats = bursts.pop(0)
            bench.check(burst_addr == first, f"request {addr:#x}: burst at {burst_addr:#x}, expected {first:#x}")
            bench.check(burst_beats <= 16, f"request {addr:#x}: burst of {burst_beats} beats")
            first = burst_addr + BEAT * burst_beats
        bench.check(first == end, f"request {addr:#x} of {length} bytes: bursts end at {first:#x}, not {end:#x}")
    bench.check(not bursts, f"{len(bursts)} bursts of client 1 beyond its requests")
    dut._log.info("peak outstanding reads %d", bench.mem.monitor.peak_reads)
    bench.report()


async def record_aw(dut, clock, handshakes):
    while True:
        await FallingEdge(dut.clk)
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            handshakes.append((clock.now, int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1))


@cocotb.test(timeout_time=20_000 * CLK_NS, timeout_unit="ns")
async def write_burst_spacing(dut):
    """The bursts of one write leave on AW in consecutive cycles once their beats are buffered.

    AXI4 allows a new AW in the cycle after a handshake, and a write port offers a burst as
    soon as all of its beats are buffered. The client sends a beat every cycle and the memory
    keeps AWREADY high, so the second burst of a request is accepted one cycle after the first.
    Each request runs alone, so no outstanding limit or response credit holds a burst back.
    """
    rng = random.Random(seed() + 8)
    bench = await setup(dut, rng)
    handshakes = []
    cocotb.start_soon(record_aw(dut, bench.clock, handshakes))
    line = 16 * BEAT
    cases = []
    for index in range(4):
        base = WRITE_BASE + 0x1000 * index
        # 16 beats up to a line end and one beat after it, then one beat on each side of a line
        cases.append((base, 17 * BEAT, [(base, 16), (base + line, 1)]))
        cases.append((base + 0x800 - BEAT, 2 * BEAT, [(base + 0x800 - BEAT, 1), (base + 0x800, 1)]))
    for addr, length, bursts in cases:
        payload = bytes(rng.randrange(256) for _ in range(length))
        handshakes.clear()
        await bench.run_writes(1, [(addr, length, 1, payload, False)])
        where = f"write of {length} bytes at {addr:#x}"
        got = [(address, beats) for _, address, beats in handshakes]
        bench.check(got == bursts, f"{where}: bursts {[(hex(a), n) for a, n in got]}")
        if len(handshakes) == 2:
            gap = handshakes[1][0] - handshakes[0][0]
            bench.check(gap == 1, f"{where}: second AW {gap} cycles after the first")
            dut._log.info("%s: second AW %d cycle(s) after the first", where, gap)
    assert await bench.wait_idle(), "busy stayed high after the writes"
    bench.report()

def run(name, sim=None, testcase=None):
    kl_sim.run_cocotb(
        toplevel="kl_dma",
        sources=SOURCES,
        test_module="test_kl_dma",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=11,
        sim=sim,
        testcase=testcase,
        timeout_s=1800,
    )


@pytest.mark.unit
def test_kl_dma():
    run("default")


@pytest.mark.unit
def test_kl_dma_verilator():
    run("verilator", sim="verilator")
