# Testbench of kl_enc on the test codes and on random legal codes
import os
import random
from pathlib import Path

import cocotb
import galois
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import kl_sim
from klmodel import code as klcode
from klmodel import encoder

CLK_NS = 10
LANES = 16
TABLE = 16
DATA_BYTES = 16

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_enc"
SOURCES = ["rtl/kl_enc.f"]

GF64 = galois.GF(2**6, irreducible_poly="x^6 + x + 1")


class Layout:
    """A packed struct as (name, width) fields, the first at the top."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


CODE = Layout(
    ("valid", 1), ("z", 7), ("nb", 6), ("mb", 5), ("punct", 9), ("shorten", 9), ("k0", 48),
    ("buf_len", 13), ("row_weight", 48), ("weight", 72), ("closing", 6),
)
ENTRY_REQ = Layout(("code", 4), ("index", 6))
ENTRY = Layout(("row", 4), ("col", 5), ("shift", 6), ("coef", 6))
ENC_REQ = Layout(("job", 3), ("code", 4), ("rv", 2), ("in_addr", 64), ("out_addr", 64), ("e_bits", 14))
DMA_REQ = Layout(("addr", 64), ("len", 16), ("job", 3))
RDATA = Layout(("data", 128), ("count", 5), ("last", 1), ("err", 1), ("job", 3))
HDR = Layout(("job", 3), ("code", 4), ("rv", 2), ("out_addr", 64), ("e_bits", 14), ("err", 1))


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def array(values, width):
    return sum(int(value) << (index * width) for index, value in enumerate(values))


def pack_code(code):
    row_weight = np.bincount([row for row, _, _, _ in code.entries], minlength=12)
    weights = list(code.weights) + [0] * (12 - code.mb)
    return CODE.pack(
        valid=1, z=code.z, nb=code.nb, mb=code.mb, punct=code.punct, shorten=code.shorten,
        k0=array(code.k0, 12), buf_len=code.buf_len, row_weight=array(row_weight, 4),
        weight=array(weights, 6), closing=code.closing,
    )


# codes


def random_code(rng, z, nb, mb, shorten=0, punct=0):
    """A legal code drawn from the rules of the design document."""
    info = nb - mb
    for _ in range(1000):
        # each information column goes to the two block rows with the fewest so far
        degree = [0] * mb
        rows = []
        for _ in range(info):
            pair = tuple(sorted(sorted(range(mb), key=lambda row: (degree[row], rng.random()))[:2]))
            for row in pair:
                degree[row] += 1
            rows.append(pair)
        rows += [tuple(sorted((j, (j + 1) % mb))) for j in range(mb)]
        entries = []
        for col, pair in enumerate(rows):
            for row in pair:
                shift = rng.randrange(z) if col < info else 0
                entries.append((row, col, shift, rng.randrange(1, 64)))
        entries.sort()
        code = klcode.Code(z, nb, mb, entries, punct=punct, shorten=shorten, name=f"random_z{z}_nb{nb}_mb{mb}")
        if code.check() == klcode.ACCEPTED:
            return code
    raise AssertionError("no legal random code found")


def case_codes():
    codes = []
    for name in klcode.names():
        if klcode.expected_reason(name) == klcode.ACCEPTED:
            code = klcode.load(name)
            assert code.check() == klcode.ACCEPTED, f"{name} is refused"
            codes.append(code)
    assert codes, "no test codes found"
    return codes


def random_codes(rng):
    return [
        random_code(rng, 48, 8, 2, shorten=40, punct=7),
        random_code(rng, 16, 18, 12, shorten=5),
        random_code(rng, 64, 6, 2, shorten=1),
        random_code(rng, 32, 12, 8, shorten=44),
        random_code(rng, 16, 24, 4, shorten=100, punct=9),
        random_code(rng, 48, 3, 2),
    ]


# memory side


def pack_info(info, rng):
    """Information symbols packed LSB first, with random unused bits in the last byte."""
    bits = len(info) * 6
    value = sum(int(symbol) << (6 * index) for index, symbol in enumerate(info))
    nbytes = (bits + 7) // 8
    value |= (rng.getrandbits(nbytes * 8 - bits) << bits) if nbytes * 8 > bits else 0
    return value.to_bytes(nbytes, "little")


class Bench:
    def __init__(self, dut, rng, codes, stall=0.3, entry_latency=(1, 4)):
        self.dut = dut
        self.rng = rng
        self.codes = codes
        self.stall = stall
        self.entry_latency = entry_latency
        self.memory = {}
        self.jobs = []
        self.headers = []
        self.beats = []
        self.read_requests = []
        self.cycle = 0

    def ready(self):
        return int(self.rng.random() >= self.stall)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        dut.rst_n.value = 0
        assert len(dut.codes) == TABLE * CODE.width, "kl_code_t layout changed"
        assert len(dut.enc_req) == ENC_REQ.width and len(dut.cw_hdr) == HDR.width
        table = [pack_code(code) for code in self.codes] + [0] * (TABLE - len(self.codes))
        dut.codes.value = array(table, CODE.width)
        for name in ("entry_req_ready", "entry_rsp", "entry_rsp_valid", "enc_req", "enc_req_valid",
                     "rd_req_ready", "rd_data", "rd_data_valid", "cw_hdr_ready", "cw_data_ready"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.clock_count())
        cocotb.start_soon(self.entry_port())
        cocotb.start_soon(self.dma())
        cocotb.start_soon(self.sinks())

    async def clock_count(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    def add_job(self, slot, fail_at=None):
        code = self.codes[slot]
        info = np.array([self.rng.randrange(64) for _ in range(code.info_symbols)])
        data = pack_info(info, self.rng)
        addr = self.rng.randrange(1 << 40)
        self.memory[addr] = data
        job = {
            "job": len(self.jobs) % 8, "code": slot, "rv": self.rng.randrange(4), "in_addr": addr,
            "out_addr": self.rng.getrandbits(64), "e_bits": self.rng.randrange(1, 9217),
            "info": info, "bytes": len(data), "fail_at": fail_at,
        }
        self.jobs.append(job)
        return job

    async def drive_requests(self):
        dut = self.dut
        for job in self.jobs:
            await FallingEdge(dut.clk)
            while self.rng.random() < self.stall / 2:
                dut.enc_req_valid.value = 0
                await FallingEdge(dut.clk)
            dut.enc_req.value = ENC_REQ.pack(**{name: job[name] for name, _ in ENC_REQ.fields})
            dut.enc_req_valid.value = 1
            # ready depends on registers only, so it tells now whether the coming edge takes the request
            while not int(dut.enc_req_ready.value):
                await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.enc_req_valid.value = 0

    async def entry_port(self):
        dut = self.dut
        pending = []
        while True:
            await FallingEdge(dut.clk)
            # the edge just passed took a request when valid and ready were both high
            dut.entry_rsp_valid.value = 0
            if pending and pending[0][0] <= self.cycle:
                _, word = pending.pop(0)
                dut.entry_rsp.value = word
                dut.entry_rsp_valid.value = 1
            ready = self.ready()
            if int(dut.entry_req_valid.value) and ready:
                request = ENTRY_REQ.unpack(int(dut.entry_req.value))
                row, col, shift, coef = self.codes[request["code"]].entries[request["index"]]
                due = max([self.cycle + self.rng.randint(*self.entry_latency)] + [p[0] + 1 for p in pending])
                pending.append((due, ENTRY.pack(row=row, col=col, shift=shift, coef=coef)))
            dut.entry_req_ready.value = ready

    async def dma(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = self.ready()
            dut.rd_req_ready.value = ready
            if not (int(dut.rd_req_valid.value) and ready):
                continue
            request = DMA_REQ.unpack(int(dut.rd_req.value))
            await FallingEdge(dut.clk)
            dut.rd_req_ready.value = 0
            self.read_requests.append((self.cycle, request))
            job = self.jobs[len(self.read_requests) - 1]
            data = self.memory.get(request["addr"], b"")
            assert request["addr"] == job["in_addr"] and request["len"] == job["bytes"], f"read request {request}"
            assert request["job"] == job["job"]
            beats = [data[i : i + DATA_BYTES] for i in range(0, len(data), DATA_BYTES)]
            if job["fail_at"] is not None:
                beats = beats[: job["fail_at"]] + [bytes(self.rng.getrandbits(8) for _ in range(DATA_BYTES))]
            for index, chunk in enumerate(beats):
                last = index == len(beats) - 1
                err = last and job["fail_at"] is not None
                while self.rng.random() < self.stall:
                    dut.rd_data_valid.value = 0
                    await FallingEdge(dut.clk)
                dut.rd_data.value = RDATA.pack(
                    data=int.from_bytes(chunk.ljust(DATA_BYTES, bytes([self.rng.getrandbits(8)])), "little"),
                    count=len(chunk), last=int(last), err=int(err), job=request["job"],
                )
                dut.rd_data_valid.value = 1
                while not int(dut.rd_data_ready.value):
                    await FallingEdge(dut.clk)
                await FallingEdge(dut.clk)
            dut.rd_data_valid.value = 0

    async def sinks(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            hdr_ready = self.ready()
            data_ready = self.ready()
            dut.cw_hdr_ready.value = hdr_ready
            dut.cw_data_ready.value = data_ready
            # sample what the coming edge takes: outputs are registered, so they hold until then
            if int(dut.cw_data_valid.value) and data_ready:
                word = int(dut.cw_data.value)
                symbols = [(word >> (1 + 6 * lane)) & 0x3F for lane in range(LANES)]
                self.beats.append((self.cycle, len(self.headers), symbols, word & 1))
            if int(dut.cw_hdr_valid.value) and hdr_ready:
                self.headers.append((self.cycle, HDR.unpack(int(dut.cw_hdr.value))))

    async def wait_done(self, budget):
        for _ in range(budget):
            await FallingEdge(self.dut.clk)
            expected_beats = sum(self.codes[job["code"]].n // LANES for job in self.jobs if job["fail_at"] is None)
            if len(self.headers) == len(self.jobs) and len(self.beats) >= expected_beats:
                for _ in range(20):
                    await FallingEdge(self.dut.clk)
                return
        raise AssertionError(f"{len(self.headers)} of {len(self.jobs)} headers and {len(self.beats)} beats after {budget} cycles")

    def check(self):
        assert len(self.headers) == len(self.jobs), f"{len(self.headers)} headers for {len(self.jobs)} jobs"
        for index, (job, (_, header)) in enumerate(zip(self.jobs, self.headers)):
            for name in ("job", "code", "rv", "out_addr", "e_bits"):
                assert header[name] == job[name], f"job {index}: header {name} {header[name]}, expected {job[name]}"
            assert header["err"] == int(job["fail_at"] is not None), f"job {index}: header err {header['err']}"
            code = self.codes[job["code"]]
            beats = [beat for beat in self.beats if beat[1] == index + 1]
            if header["err"]:
                assert not beats, f"job {index}: data after a failed fetch"
                continue
            assert len(beats) == code.n // LANES, f"job {index}: {len(beats)} beats"
            assert [beat[3] for beat in beats] == [0] * (len(beats) - 1) + [1], f"job {index}: last flags"
            word = np.array([symbol for beat in beats for symbol in beat[2]])
            expected = encoder.encode(code, job["info"])
            assert np.array_equal(word, expected), (
                f"job {index} on {code!r}: codeword differs at symbols {np.flatnonzero(word != expected)[:16].tolist()}"
            )
            syndrome = GF64(code.H()) @ GF64(word)
            assert not np.any(syndrome), f"job {index} on {code!r}: H c != 0"
        assert all(beat[1] >= 1 for beat in self.beats), "data before the first header"


async def run_jobs(dut, codes, jobs, rng, stall, budget, entry_latency=(1, 4)):
    bench = Bench(dut, rng, codes, stall=stall, entry_latency=entry_latency)
    await bench.start()
    for slot, fail_at in jobs:
        bench.add_job(slot, fail_at)
    cocotb.start_soon(bench.drive_requests())
    await bench.wait_done(budget)
    bench.check()
    return bench


@cocotb.test(timeout_time=40000 * CLK_NS, timeout_unit="ns")
async def case_codes_random_stalls(dut):
    rng = random.Random(seed())
    codes = case_codes()
    jobs = [(slot, None) for slot in range(len(codes)) for _ in range(4)]
    rng.shuffle(jobs)
    await run_jobs(dut, codes, jobs, rng, stall=0.3, budget=38000)


@cocotb.test(timeout_time=40000 * CLK_NS, timeout_unit="ns")
async def random_codes_random_stalls(dut):
    rng = random.Random(seed() + 1)
    codes = random_codes(rng)
    jobs = [(slot, None) for slot in range(len(codes)) for _ in range(3)]
    rng.shuffle(jobs)
    await run_jobs(dut, codes, jobs, rng, stall=0.3, budget=38000, entry_latency=(1, 8))


@cocotb.test(timeout_time=20000 * CLK_NS, timeout_unit="ns")
async def read_errors(dut):
    """A fetch that ends early with err: header with err, no data, later jobs unharmed."""
    rng = random.Random(seed() + 2)
    codes = case_codes()
    jobs = []
    for slot, code in enumerate(codes):
        beats = -(-((code.info_symbols * 6 + 7) // 8) // DATA_BYTES)
        jobs += [(slot, None), (slot, beats // 2), (slot, 0), (slot, beats - 1), (slot, None)]
    await run_jobs(dut, codes, jobs, rng, stall=0.2, budget=18000)


@cocotb.test(timeout_time=20000 * CLK_NS, timeout_unit="ns")
async def full_rate_overlap(dut):
    """With no stalls the fetch of the next job runs while the current one is coded and sent."""
    rng = random.Random(seed() + 3)
    codes = case_codes()
    jobs = [(slot, None) for slot in range(len(codes)) for _ in range(3)]
    bench = await run_jobs(dut, codes, jobs, rng, stall=0.0, budget=18000, entry_latency=(2, 2))
    overlapped = 0
    for index in range(1, len(jobs)):
        request_cycle = bench.read_requests[index][0]
        last_beat = max(beat[0] for beat in bench.beats if beat[1] == index)
        overlapped += request_cycle < last_beat
    assert overlapped == len(jobs) - 1, f"only {overlapped} of {len(jobs) - 1} fetches overlapped"
    dut._log.info("%d jobs in %d cycles", len(jobs), bench.cycle)


def run(name, sim=None):
    kl_sim.run_cocotb(
        toplevel="kl_enc",
        sources=SOURCES,
        test_module="test_kl_enc",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=9,
        sim=sim,
        timeout_s=1200,
    )


@pytest.mark.unit
def test_kl_enc():
    run("default")


@pytest.mark.unit
def test_kl_enc_verilator():
    run("verilator", sim="verilator")
