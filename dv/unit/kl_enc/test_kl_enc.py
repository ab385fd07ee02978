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
from unit.kl_structs import CODE, pack_code, pack_table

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


ENTRY_REQ = Layout(("code", 4), ("index", 7))
ENTRY_RSP = Layout(
    ("row", 4), ("col", 5), ("shift", 6), ("coef", 6), ("half", 2), ("three", 1), ("other_lo", 4), ("other_hi", 4),
)
ENC_REQ = Layout(("job", 3), ("code", 4), ("rv", 2), ("in_addr", 64), ("out_addr", 64), ("e_bits", 14))
DMA_REQ = Layout(("addr", 64), ("len", 17), ("job", 3))
RDATA = Layout(("data", 128), ("count", 5), ("last", 1), ("err", 1), ("job", 3))
HDR = Layout(("job", 3), ("code", 4), ("rv", 2), ("out_addr", 64), ("e_bits", 14), ("err", 1))


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def entry_link(code, row, col):
    """Message half and other block rows of an entry, as the commit works them out."""
    rows = sorted(r for r, c, _, _ in code.entries if c == col)
    others = [r for r in rows if r != row]
    return {"half": rows.index(row), "three": int(len(rows) == 3), "other_lo": others[0], "other_hi": others[-1]}


# codes


def draw_entries(rng, z, mb, weights):
    """Entries of information columns of the given weights, then the dual-diagonal parity columns."""
    # each information column goes to the block rows with the fewest entries so far
    degree = [0] * mb
    rows = []
    for weight in weights:
        picked = sorted(sorted(range(mb), key=lambda row: (degree[row], rng.random()))[:weight])
        for row in picked:
            degree[row] += 1
        rows.append(picked)
    rows += [sorted((j, (j + 1) % mb)) for j in range(mb)]
    entries = []
    for col, picked in enumerate(rows):
        for row in picked:
            shift = rng.randrange(z) if col < len(weights) else 0
            entries.append((row, col, shift, rng.randrange(1, 64)))
    return entries


def random_code(rng, z, nb, mb, shorten=0, punct=0):
    """A legal code drawn from the rules of the design document."""
    info = nb - mb
    for _ in range(1000):
        entries = sorted(draw_entries(rng, z, mb, [2] * info))
        code = klcode.Code(z, nb, mb, entries, punct=punct, shorten=shorten, name=f"random_z{z}_nb{nb}_mb{mb}")
        if code.check() == klcode.ACCEPTED:
            return code
    raise AssertionError("no legal random code found")


class MixedCode:
    """A code with information columns of weight 2 or 3, worked out with galois alone."""

    def __init__(self, z, nb, mb, entries, punct=0, shorten=0, name=None):
        self.z, self.nb, self.mb = z, nb, mb
        self.entries = sorted(entries)
        self.punct, self.shorten = punct, shorten
        self.k0 = (0, 0, 0, 0)
        self.name = name

    @property
    def n(self):
        return self.nb * self.z

    @property
    def k(self):
        return (self.nb - self.mb) * self.z

    @property
    def info_symbols(self):
        return self.k - self.shorten

    @property
    def buf_len(self):
        return 6 * (self.n - self.punct - self.shorten)

    def parity(self):
        first = self.nb - self.mb
        coef = {(row, col - first): value for row, col, _, value in self.entries if col >= first}
        a = [coef[(j, j)] for j in range(self.mb)]
        b = [coef[(j, (j - 1) % self.mb)] for j in range(self.mb)]
        return a, b

    @property
    def weights(self):
        a, b = self.parity()
        w = [GF64(1)]
        for j in range(self.mb - 1):
            w.append(w[j] * GF64(a[j]) / GF64(b[j + 1]))
        return [int(value) for value in w]

    @property
    def closing(self):
        a, b = self.parity()
        return int(GF64(self.weights[-1]) * GF64(a[-1]) + GF64(b[0]))

    def H(self):
        h = np.zeros((self.mb * self.z, self.n), dtype=np.int64)
        position = np.arange(self.z)
        for row, col, shift, coef in self.entries:
            h[row * self.z + position, col * self.z + (position + shift) % self.z] = coef
        return h

    def __repr__(self):
        return f"MixedCode({self.name} Z={self.z} nb={self.nb} mb={self.mb} P={self.punct} S={self.shorten})"


def mixed_code(rng, z, nb, mb, threes, shorten=0, punct=0, max_row=12):
    """A legal code with threes information columns of weight 3 and the rest of weight 2."""
    info = nb - mb
    for _ in range(1000):
        heavy = set(rng.sample(range(info), threes))
        entries = draw_entries(rng, z, mb, [3 if col in heavy else 2 for col in range(info)])
        row_weight = np.bincount([row for row, _, _, _ in entries], minlength=mb)
        if row_weight.min() < 3 or row_weight.max() > max_row:
            continue
        name = f"z{z}_nb{nb}_mb{mb}_{threes}_of_{info}_weight3"
        code = MixedCode(z, nb, mb, entries, punct=punct, shorten=shorten, name=name)
        if code.closing != 0:
            return code
    raise AssertionError("no legal mixed code found")


def mixed_codes(rng):
    codes = [
        mixed_code(rng, 16, 24, 6, 18),
        mixed_code(rng, 64, 6, 3, 3, shorten=3, punct=5),
        mixed_code(rng, 48, 8, 4, 2, shorten=40, punct=7),
        mixed_code(rng, 32, 12, 8, 2, shorten=44),
        mixed_code(rng, 16, 18, 12, 2, shorten=5),
        mixed_code(rng, 32, 6, 4, 2, shorten=1),
        mixed_code(rng, 16, 24, 5, 1, shorten=100, punct=9),
    ]
    # the largest legal code and one just past the 48 entries of release 1.0
    assert [len(code.entries) for code in codes[:: len(codes) - 1]] == [66, 49]
    return codes


def tems_mixed_codes(rng):
    """Codes whose rows only the T-EMS check node takes, up to the heaviest legal row of 22."""
    codes = [
        mixed_code(rng, 16, 24, 4, 20, max_row=24),
        mixed_code(rng, 16, 24, 4, 14, shorten=37, punct=11, max_row=24),
        mixed_code(rng, 16, 24, 5, 19, shorten=3, max_row=24),
        mixed_code(rng, 16, 22, 4, 12, shorten=60, punct=16, max_row=24),
    ]
    rows = [(0, 1, 2 + col % 2) for col in range(20)] + [sorted((j, (j + 1) % 4)) for j in range(4)]
    while True:
        entries = [(row, col, rng.randrange(16) if col < 20 else 0, rng.randrange(1, 64))
                   for col, picked in enumerate(rows) for row in picked]
        heaviest = MixedCode(16, 24, 4, entries, shorten=5, name="z16_nb24_mb4_rows_22_22_12_12")
        if heaviest.closing != 0:
            break
    codes.append(heaviest)
    for code, offset in zip(codes, (None, 4, None, 255, 0)):
        code.kind = klcode.TEMS
        code.offset = offset
    assert max(row_weights(heaviest)) == 22 and min(max(row_weights(code)) for code in codes) > 12
    return codes


def case_codes(kind=klcode.EMS):
    """The accepted test codes of one check-node kind."""
    codes = []
    for name in klcode.names():
        if klcode.expected_reason(name) == klcode.ACCEPTED:
            code = klcode.load(name)
            assert code.check() == klcode.ACCEPTED, f"{name} is refused"
            if code.kind == kind:
                codes.append(code)
    assert codes, f"no {kind} test codes found"
    return codes


def row_weights(code):
    return set(np.bincount([row for row, _, _, _ in code.entries]).tolist())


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


def fetch_beats(code):
    return -(-((code.info_symbols * 6 + 7) // 8) // DATA_BYTES)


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
        self.accepted = []
        self.cycle = 0

    def ready(self):
        return int(self.rng.random() >= self.stall)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        dut.rst_n.value = 0
        assert len(dut.codes) == TABLE * CODE.width, "kl_code_t layout changed"
        assert len(dut.enc_req) == ENC_REQ.width and len(dut.cw_hdr) == HDR.width
        self.load_table()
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

    def load_table(self):
        table = [pack_code(code) for code in self.codes] + [0] * (TABLE - len(self.codes))
        self.dut.codes.value = pack_table(table)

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
            "info": info, "bytes": len(data), "fail_at": fail_at, "table_code": code,
        }
        self.jobs.append(job)
        return job

    async def drive_requests(self, first=0):
        dut = self.dut
        for job in self.jobs[first:]:
            await FallingEdge(dut.clk)
            while self.rng.random() < self.stall / 2:
                dut.enc_req_valid.value = 0
                await FallingEdge(dut.clk)
            dut.enc_req.value = ENC_REQ.pack(**{name: job[name] for name, _ in ENC_REQ.fields})
            dut.enc_req_valid.value = 1
            # ready depends on registers only, so it tells now whether the coming edge takes the request
            while not int(dut.enc_req_ready.value):
                await FallingEdge(dut.clk)
            self.accepted.append(self.cycle)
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
                code = self.codes[request["code"]]
                assert request["index"] < len(code.entries), f"entry {request['index']} of {code!r} requested"
                row, col, shift, coef = code.entries[request["index"]]
                due = max([self.cycle + self.rng.randint(*self.entry_latency)] + [p[0] + 1 for p in pending])
                word = ENTRY_RSP.pack(row=row, col=col, shift=shift, coef=coef, **entry_link(code, row, col))
                pending.append((due, word))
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
            expected_beats = sum(job["table_code"].n // LANES for job in self.jobs if job["fail_at"] is None)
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
            code = job["table_code"]
            beats = [beat for beat in self.beats if beat[1] == index + 1]
            if header["err"]:
                assert not beats, f"job {index}: data after a failed fetch"
                continue
            assert len(beats) == code.n // LANES, f"job {index}: {len(beats)} beats"
            assert [beat[3] for beat in beats] == [0] * (len(beats) - 1) + [1], f"job {index}: last flags"
            word = np.array([symbol for beat in beats for symbol in beat[2]])
            if isinstance(code, MixedCode):
                # with D != 0 the parity is unique, so the information part and H c = 0 pin the whole word
                expected = np.zeros(code.k, dtype=np.int64)
                expected[: code.info_symbols] = job["info"]
                word_part = word[: code.k]
            else:
                expected = encoder.encode(code, job["info"])
                word_part = word
            assert np.array_equal(word_part, expected), (
                f"job {index} on {code!r}: codeword differs at symbols "
                f"{np.flatnonzero(word_part != expected)[:16].tolist()}"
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


async def shuffled_jobs(dut, codes, repeats, rng, entry_latency=(1, 4)):
    """Each code a given number of times, in random order with random stalls."""
    jobs = [(slot, None) for slot in range(len(codes)) for _ in range(repeats)]
    rng.shuffle(jobs)
    await run_jobs(dut, codes, jobs, rng, stall=0.3, budget=38000, entry_latency=entry_latency)


@cocotb.test(timeout_time=40000 * CLK_NS, timeout_unit="ns")
async def case_codes_random_stalls(dut):
    rng = random.Random(seed())
    await shuffled_jobs(dut, case_codes(), 4, rng)


@cocotb.test(timeout_time=40000 * CLK_NS, timeout_unit="ns")
async def random_codes_random_stalls(dut):
    rng = random.Random(seed() + 1)
    await shuffled_jobs(dut, random_codes(rng), 3, rng, entry_latency=(1, 8))


@cocotb.test(timeout_time=20000 * CLK_NS, timeout_unit="ns")
async def read_errors(dut):
    """A fetch that ends early with err: header with err, no data, later jobs unharmed."""
    rng = random.Random(seed() + 2)
    codes = case_codes()
    jobs = []
    for slot, code in enumerate(codes):
        beats = fetch_beats(code)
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


@cocotb.test(timeout_time=40000 * CLK_NS, timeout_unit="ns")
async def mixed_codes_random_stalls(dut):
    """Information columns of weight 2 and 3, up to 66 entries, checked with galois."""
    rng = random.Random(seed() + 4)
    await shuffled_jobs(dut, mixed_codes(rng), 3, rng, entry_latency=(1, 8))


@cocotb.test(timeout_time=20000 * CLK_NS, timeout_unit="ns")
async def mixed_read_errors(dut):
    rng = random.Random(seed() + 5)
    codes = mixed_codes(rng)
    jobs = []
    for slot, code in enumerate(codes):
        jobs += [(slot, fetch_beats(code) // 2), (slot, None)]
    await run_jobs(dut, codes, jobs, rng, stall=0.2, budget=18000)


@cocotb.test(timeout_time=40000 * CLK_NS, timeout_unit="ns")
async def tems_case_codes(dut):
    """The T-EMS test codes, rows of 17 and 22 among them, with random stalls and read errors.
    The code struct carries each code's kind and offset, which the encoder must ignore."""
    rng = random.Random(seed() + 7)
    codes = case_codes(klcode.TEMS)
    weights = set().union(*(row_weights(code) for code in codes))
    assert {17, 22} <= weights, f"row weights of the T-EMS codes: {sorted(weights)}"
    jobs = [(slot, None) for slot in range(len(codes)) for _ in range(3)]
    jobs += [(slot, fetch_beats(code) // 2) for slot, code in enumerate(codes)]
    rng.shuffle(jobs)
    await run_jobs(dut, codes, jobs, rng, stall=0.3, budget=38000, entry_latency=(1, 8))


@cocotb.test(timeout_time=40000 * CLK_NS, timeout_unit="ns")
async def tems_mixed_codes_random_stalls(dut):
    """Random T-EMS codes with rows of 13 to 22, checked with galois."""
    rng = random.Random(seed() + 8)
    await shuffled_jobs(dut, tems_mixed_codes(rng), 3, rng, entry_latency=(1, 8))


@cocotb.test(timeout_time=20000 * CLK_NS, timeout_unit="ns")
async def invalidate_during_job(dut):
    """INVALIDATE of code 0 in the cycle after the first job's read request. The table then shows
    the entry as kl_regs does, with valid and k0_aligned at 0 and every other field held, and the
    jobs taken before and after it must all finish on the old code."""
    rng = random.Random(seed() + 9)
    base = klcode.load("n384_r56")
    code = klcode.Code(base.z, base.nb, base.mb, base.entries, name="n384_r56_p0_s0")
    assert code.check() == klcode.ACCEPTED
    codes = [code, klcode.load("n192_r12")]
    bench = Bench(dut, rng, codes, stall=0.2)
    await bench.start()
    for slot in (0, 0, 1, 0):
        bench.add_job(slot)
    cocotb.start_soon(bench.drive_requests())

    while not bench.read_requests:
        await FallingEdge(dut.clk)
    assert len(bench.read_requests) == 1 and not bench.headers, "INVALIDATE came too late"
    words = [pack_code(code, valid=0, k0_aligned=0), pack_code(codes[1])]
    dut.codes.value = pack_table(words + [0] * (TABLE - len(words)))

    await bench.wait_done(12000)
    bench.check()


@cocotb.test(timeout_time=40000 * CLK_NS, timeout_unit="ns")
async def encode_cycles(dut):
    """Cycles from an accepted request to the last codeword beat of one job alone, with no stalls."""
    rng = random.Random(seed() + 6)
    codes = case_codes() + mixed_codes(rng) + case_codes(klcode.TEMS)
    bench = Bench(dut, rng, [], stall=0.0, entry_latency=(2, 2))
    await bench.start()
    # the encoder is idle between jobs here, so the table can be rewritten under it
    for index, code in enumerate(codes):
        slot = index % TABLE
        bench.codes = codes[index - slot : index + 1]
        bench.load_table()
        bench.add_job(slot)
        await bench.drive_requests(first=index)
        await bench.wait_done(4000)
        last_beat = max(beat[0] for beat in bench.beats if beat[1] == index + 1)
        dut._log.info(
            "encode cycles: %s (N=%d, %d entries): %d", code.name, code.n, len(code.entries),
            last_beat - bench.accepted[index],
        )
    bench.check()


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
def test_mixed_code_agrees_with_model():
    """The galois working of the test codes of both kinds gives the model's weights, D and H."""
    for code in case_codes() + case_codes(klcode.TEMS):
        mixed = MixedCode(code.z, code.nb, code.mb, code.entries)
        assert mixed.weights == list(code.weights), f"{code!r}: weights"
        assert mixed.closing == code.closing, f"{code!r}: D"
        assert np.array_equal(mixed.H(), code.H()), f"{code!r}: H"


@pytest.mark.unit
def test_kl_enc():
    run("default")


@pytest.mark.unit
def test_kl_enc_verilator():
    run("verilator", sim="verilator")
