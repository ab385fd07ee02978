# Testbench of kl_unload: packed output bytes, write errors and response order
import os
import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

import kl_sim
from klmodel import ratematch

CLK_NS = 10
LANES = 16
BEAT = 16
ST_OK = 0
ST_DECODE_FAIL = 1
ST_WRITE_ERR = 6
ST_ABORTED = 7

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_unload"
SOURCES = ["rtl/kl_unload.f"]


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


REQ = [("job", 3), ("out_addr", 64), ("info_syms", 9), ("write", 1), ("status", 4), ("iters", 5), ("weight", 10)]
RSP = [("job", 3), ("status", 4), ("iters", 5), ("weight", 10)]
DMA_REQ = [("addr", 64), ("len", 17), ("job", 3)]
WDATA = [("data", 128), ("last", 1)]
WRSP = [("job", 3), ("err", 1)]


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.stall = 0.3
        self.write_errors = set()
        self.requests = deque()
        self.writes = deque()
        self.unanswered = deque()
        self.responses = deque()
        self.failures = []
        # Inputs are written at once and not at the end of the time step, because on
        # Verilator the first evaluation would otherwise see their random start values.
        dut.rst_n.value = Immediate(1)
        for name in ("clk", "unload_req_valid", "unload_data_valid", "wr_req_ready", "wr_data_ready",
                     "wr_rsp_valid", "dec_rsp_ready", "unload_req", "unload_data", "wr_rsp"):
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
        for coroutine in (self.take_requests(), self.take_data(), self.give_responses(), self.take_responses()):
            cocotb.start_soon(coroutine)

    def ready(self):
        return int(self.rng.random() >= self.stall)

    async def take_requests(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = self.ready()
            dut.wr_req_ready.value = ready
            if ready and int(dut.wr_req_valid.value):
                self.requests.append(unpack(DMA_REQ, int(dut.wr_req.value)))

    async def take_data(self):
        dut = self.dut
        data = bytearray()
        while True:
            await FallingEdge(dut.clk)
            ready = self.ready()
            dut.wr_data_ready.value = ready
            if ready and int(dut.wr_data_valid.value):
                beat = unpack(WDATA, int(dut.wr_data.value))
                data += beat["data"].to_bytes(BEAT, "little")
                if beat["last"]:
                    if not self.requests:
                        self.failures.append("output data without a request")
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
            for _ in range(self.rng.randrange(40)):
                await FallingEdge(dut.clk)
            dut.wr_rsp.value = pack(WRSP, {"job": request["job"], "err": int(request["addr"] in self.write_errors)})
            dut.wr_rsp_valid.value = 1
            while not int(dut.wr_rsp_ready.value):
                await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.wr_rsp_valid.value = 0

    async def take_responses(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = self.ready()
            dut.dec_rsp_ready.value = ready
            if ready and int(dut.dec_rsp_valid.value):
                self.responses.append(unpack(RSP, int(dut.dec_rsp.value)))

    async def send(self, request, symbols):
        dut = self.dut
        dut.unload_req.value = pack(REQ, request)
        dut.unload_req_valid.value = 1
        while not int(dut.unload_req_ready.value):
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.unload_req_valid.value = 0
        if not request["write"]:
            return
        total = (request["info_syms"] + LANES - 1) // LANES
        for beat in range(total):
            while self.rng.random() < self.stall:
                dut.unload_data_valid.value = 0
                await FallingEdge(dut.clk)
            chunk = symbols[LANES * beat : LANES * beat + LANES]
            # symbols past info_syms carry junk that must not reach memory
            chunk += [self.rng.randrange(64) for _ in range(LANES - len(chunk))]
            word = sum(symbol << (6 * lane) for lane, symbol in enumerate(chunk))
            dut.unload_data.value = (word << 1) | int(beat == total - 1)
            dut.unload_data_valid.value = 1
            while not int(dut.unload_data_ready.value):
                await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.unload_data_valid.value = 0

    async def check(self, cases):
        for request, symbols in cases:
            where = f"job {request['job']} with {request['info_syms']} symbols, write {request['write']}"
            for _ in range(20000):
                if self.responses:
                    break
                await FallingEdge(self.dut.clk)
            else:
                raise AssertionError(f"{where}: no response")
            rsp = self.responses.popleft()
            status = request["status"]
            if request["write"] and request["out_addr"] in self.write_errors:
                status = ST_WRITE_ERR
            expected = {"job": request["job"], "status": status, "iters": request["iters"],
                        "weight": request["weight"]}
            if rsp != expected:
                self.failures.append(f"{where}: response {rsp}, expected {expected}")
            if not request["write"]:
                continue
            if not self.writes:
                self.failures.append(f"{where}: no write")
                continue
            dma, data = self.writes.popleft()
            packed = ratematch.pack_symbols(symbols)
            want = {"addr": request["out_addr"], "len": len(packed), "job": request["job"]}
            if dma != want:
                self.failures.append(f"{where}: write request {dma}, expected {want}")
            beats = (len(packed) + BEAT - 1) // BEAT
            if len(data) != BEAT * beats:
                self.failures.append(f"{where}: {len(data) // BEAT} beats, expected {beats}")
            if data[: len(packed)] != packed:
                index = next((i for i in range(len(packed)) if i >= len(data) or data[i] != packed[i]), 0)
                self.failures.append(f"{where}: byte {index} differs")

    def report(self):
        if self.writes:
            self.failures.append(f"{len(self.writes)} writes left over")
        assert not self.failures, f"{len(self.failures)} problems:\n  " + "\n  ".join(self.failures[:12])


def make_case(rng, number, info_syms, write=True, status=None):
    request = {
        "job": number % 8,
        "out_addr": 0x4000_0000 + 0x1000 * number + rng.randrange(32),
        "info_syms": info_syms,
        "write": int(write),
        "status": rng.choice([ST_OK, ST_DECODE_FAIL, ST_ABORTED]) if status is None else status,
        "iters": rng.randrange(32),
        "weight": rng.randrange(1024),
    }
    return request, [rng.randrange(64) for _ in range(info_syms)]


@cocotb.test(timeout_time=500_000 * CLK_NS, timeout_unit="ns")
async def sizes(dut):
    """Every length around the beat and byte boundaries, and the codes' K - S."""
    rng = random.Random(seed())
    bench = Bench(dut, rng)
    await bench.start()
    lengths = [1, 2, 3, 4, 15, 16, 17, 21, 22, 32, 63, 64, 85, 86, 96, 112, 168, 256, 288, 320, 384, 511]
    cases = []
    for number, info_syms in enumerate(lengths):
        cases.append(make_case(rng, number, info_syms))
        await bench.send(*cases[-1])
    await bench.check(cases)
    bench.report()


@cocotb.test(timeout_time=500_000 * CLK_NS, timeout_unit="ns")
async def mixed(dut):
    """Jobs with and without output, write errors, statuses passed through, responses in order."""
    rng = random.Random(seed() + 1)
    bench = Bench(dut, rng)
    await bench.start()
    cases = []
    for number in range(40):
        write = rng.random() < 0.7
        case = make_case(rng, number, rng.randrange(1, 321), write=write)
        if write and rng.random() < 0.25:
            bench.write_errors.add(case[0]["out_addr"])
        cases.append(case)
    pending = cocotb.start_soon(bench.check(cases))
    for case in cases:
        await bench.send(*case)
    await pending
    assert bench.write_errors, "no write error was drawn"
    bench.report()


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def full_rate(dut):
    """Without backpressure a 320-symbol job takes its 20 beats and a short turnaround."""
    rng = random.Random(seed() + 2)
    bench = Bench(dut, rng)
    bench.stall = 0.0
    await bench.start()
    cases = [make_case(rng, number, 320) for number in range(4)]
    start = cocotb.utils.get_sim_time("ns") / CLK_NS
    for case in cases:
        await bench.send(*case)
    cycles = cocotb.utils.get_sim_time("ns") / CLK_NS - start
    await bench.check(cases)
    dut._log.info("4 jobs of 20 beats taken in %d cycles", cycles)
    if cycles >= 4 * (20 + 16):
        bench.failures.append(f"4 jobs of 20 beats took {cycles} cycles")
    bench.report()


def run(name, sim=None, testcase=None):
    kl_sim.run_cocotb(
        toplevel="kl_unload",
        sources=SOURCES,
        test_module="test_kl_unload",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=31,
        sim=sim,
        testcase=testcase,
    )


@pytest.mark.unit
def test_kl_unload():
    run("default")


@pytest.mark.unit
def test_kl_unload_verilator():
    run("verilator", sim="verilator")
