# Testbench of kl_hist: counts, window reads with and without clear, clears and their races
import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

import kl_sim

CLK_NS = 10
BINS = 32
FAIL_BIN = 31
MAX_ITER = 30
PAIRS = BINS // 2
RSP_LIMIT = 16

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_hist"
SOURCES = ["rtl/kl_hist.f", "dv/unit/kl_hist/tb_kl_hist.sv"]


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


class Model:
    """The counters of the interface specification, changed in the order of the cycle's accesses."""

    def __init__(self, codes, bits):
        self.codes = codes
        self.top = (1 << bits) - 1
        self.counts = [[0] * BINS for _ in range(codes)]

    def read(self, code, bin_, clear):
        value = self.counts[code][bin_]
        if clear and bin_ != 0:
            self.counts[code][bin_] = 0
        return value

    def clear(self, mask):
        for code in range(self.codes):
            if (mask >> code) & 1:
                self.counts[code] = [0] * BINS

    def event(self, ctrl, code, fail, iters, added):
        enable, kind = ctrl
        if not enable or (kind == 1 and added) or (kind == 2 and not added):
            return
        bin_ = FAIL_BIN if fail else iters
        if bin_ != 0:
            self.counts[code][bin_] = min(self.counts[code][bin_] + 1, self.top)


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.codes = int(dut.Codes.value)
        self.bits = int(dut.CountBits.value)
        self.model = Model(self.codes, self.bits)
        self.ctrl = (0, 0)
        self.pending = None
        self.cycle = 0
        self.failures = []
        self.taken = 0
        self.answered = 0
        self.full_cycles = 0
        # Inputs are written at once, because on Verilator the first evaluation would
        # otherwise see their random start values.
        dut.rst_n.value = Immediate(1)
        for name in ("clk", "ctrl", "hist_event", "hist_event_valid", "clear_valid", "clear_mask", "rd_req",
                     "rd_req_valid"):
            getattr(dut, name).value = Immediate(0)

    async def start(self):
        # reset falls before the first clock edge, so the RAM keeps its random start state
        await Timer(1, "ns")
        self.dut.rst_n.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(self.dut.clk, CLK_NS, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    def fail(self, text):
        self.failures.append(f"cycle {self.cycle}: {text}")

    async def step(self, event=None, read=None, clear=None, ctrl=None):
        """Drive one cycle from a falling edge to the next and apply what the rising edge took to the model."""
        dut = self.dut
        if ctrl is not None:
            self.ctrl = ctrl
            dut.ctrl.value = (ctrl[0] << 2) | ctrl[1]
        # the event source and the register block only ask when the unit's ready says so
        take_event = event is not None and int(dut.hist_event_ready.value) == 1
        take_read = read is not None and self.pending is None and int(dut.rd_req_ready.value) == 1
        if event is not None and not take_event:
            self.full_cycles += 1
        if take_event:
            code, fail, iters, added = event
            dut.hist_event.value = (code << 7) | (fail << 6) | (iters << 1) | added
        dut.hist_event_valid.value = int(take_event)
        if take_read:
            code, bin_, clear_read = read
            dut.rd_req.value = (code << 6) | (bin_ << 1) | clear_read
        dut.rd_req_valid.value = int(take_read)
        dut.clear_valid.value = int(clear is not None)
        dut.clear_mask.value = clear or 0
        await FallingEdge(dut.clk)
        self.cycle += 1

        self.check_response()
        if take_read:
            self.pending = (self.model.read(*read), self.cycle, read)
        if clear is not None:
            self.model.clear(clear)
            if clear and not int(dut.busy.value):
                self.fail(f"STATUS busy low after a clear of mask {clear:#x}")
        if take_event:
            self.model.event(self.ctrl, *event)
            self.taken += 1
        return take_event, take_read

    def check_response(self):
        dut = self.dut
        if int(dut.rd_rsp_valid.value):
            if self.pending is None:
                self.fail("response without a read")
                return
            want, accepted, read = self.pending
            got = int(dut.rd_rsp.value)
            if got != want:
                self.fail(f"read of code {read[0]} bin {read[1]} clear {read[2]} gave {got}, expected {want}")
            self.pending = None
            self.answered += 1
        elif self.pending is not None and self.cycle - self.pending[1] > RSP_LIMIT:
            self.fail(f"read of {self.pending[2]} not answered in {RSP_LIMIT} cycles")
            self.pending = None

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def read(self, code, bin_, clear=0):
        while not (await self.step(read=(code, bin_, clear)))[1]:
            pass
        while self.pending is not None:
            await self.step()

    async def wait_pass(self, limit):
        for _ in range(limit):
            if not int(self.dut.busy.value):
                return
            await self.step()
        self.fail(f"clear pass still running after {limit} cycles")

    async def check_all(self, clear=0):
        """Read every counter, after the queue has drained."""
        await self.idle(8)
        for code in range(self.codes):
            for bin_ in range(BINS):
                await self.read(code, bin_, clear)

    def random_event(self, codes=None, bins=None):
        rng = self.rng
        code = rng.choice(codes) if codes else rng.randrange(self.codes)
        if bins:
            bin_ = rng.choice(bins)
            fail, iters = (1, rng.randrange(MAX_ITER + 1)) if bin_ == FAIL_BIN else (0, bin_)
        else:
            fail = int(rng.random() < 0.2)
            iters = rng.randrange(MAX_ITER + 1)
        return code, fail, iters, rng.randrange(2)

    def random_read(self, codes=None, bins=None, clear_share=0.5):
        rng = self.rng
        code = rng.choice(codes) if codes else rng.randrange(self.codes)
        bin_ = rng.choice(bins) if bins else rng.randrange(BINS)
        return code, bin_, int(rng.random() < clear_share)

    def report(self):
        self.dut._log.info("%d cycles, %d events taken, %d reads answered, %d cycles with the queue full",
                           self.cycle, self.taken, self.answered, self.full_cycles)
        assert not self.failures, f"{len(self.failures)} problems:\n  " + "\n  ".join(self.failures[:12])


async def traffic(bench, cycles, event_rate, read_rate, clear_rate, ctrl_rate, codes=None, bins=None,
                  clear_share=0.5):
    rng = bench.rng
    for _ in range(cycles):
        event = bench.random_event(codes, bins) if rng.random() < event_rate else None
        read = bench.random_read(codes, bins, clear_share) if rng.random() < read_rate else None
        clear = None
        if rng.random() < clear_rate:
            clear = rng.randrange(1, 1 << bench.codes)
            if codes and rng.random() < 0.7:
                clear = sum(1 << code for code in rng.sample(codes, rng.randrange(1, len(codes) + 1)))
        ctrl = (int(rng.random() < 0.8), rng.randrange(4)) if rng.random() < ctrl_rate else None
        await bench.step(event, read, clear, ctrl)


def hot_set(bench, count):
    """A few codes and bins, so that events and reads meet on one counter and on the two halves of one word."""
    rng = bench.rng
    codes = rng.sample(range(bench.codes), min(count, bench.codes))
    pair = rng.randrange(PAIRS)
    bins = sorted({2 * pair, 2 * pair + 1, FAIL_BIN, rng.randrange(1, BINS)})
    return codes, bins


@cocotb.test(timeout_time=20_000 * CLK_NS, timeout_unit="ns")
async def reset_pass(dut):
    """Reads during the pass after reset return 0 plus the events counted since, from a random RAM."""
    rng = random.Random(seed())
    bench = Bench(dut, rng)
    await bench.start()
    if not int(dut.busy.value):
        bench.fail("STATUS busy low in the first cycle after reset")
    codes, bins = hot_set(bench, 2)
    await bench.step(ctrl=(1, 0))
    words = bench.codes * PAIRS
    for _ in range(words // 2):
        event = bench.random_event(codes, bins) if rng.random() < 0.5 else None
        read = bench.random_read(codes if rng.random() < 0.5 else None, bins if rng.random() < 0.5 else None)
        await bench.step(event, read)
    if not int(dut.busy.value):
        bench.fail("STATUS busy fell before the pass could have written every word")
    await bench.wait_pass(words + 4)
    for _ in range(20):
        if int(dut.busy.value):
            bench.fail("STATUS busy rose again without a clear")
        await bench.step(bench.random_event(codes, bins))
    await bench.check_all()
    bench.report()


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def random_traffic(dut):
    """Random events, reads with and without clear, rare clears and ENABLE and FILTER changes."""
    rng = random.Random(seed() + 1)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.step(ctrl=(1, 0))
    await bench.wait_pass(bench.codes * PAIRS + 4)
    codes, bins = hot_set(bench, 3)
    for _ in range(6):
        await traffic(bench, 300, 0.6, 0.5, 0.003, 0.01)
        await traffic(bench, 300, 0.8, 0.6, 0.003, 0.01, codes, bins)
    await bench.check_all(clear=1)
    await bench.check_all()
    bench.report()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def same_word(dut):
    """Back-to-back events on one counter and on both counters of one word, with reads in the same cycles."""
    rng = random.Random(seed() + 2)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.step(ctrl=(1, 0))
    await bench.wait_pass(bench.codes * PAIRS + 4)
    for _ in range(8):
        code = rng.randrange(bench.codes)
        pair = rng.randrange(1, PAIRS)
        bins = [2 * pair, 2 * pair + 1]
        await traffic(bench, 100, 1.0, 1.0, 0.0, 0.0, [code], bins[:1])
        await traffic(bench, 100, 1.0, 1.0, 0.0, 0.0, [code], bins)
        await traffic(bench, 100, 1.0, 1.0, 0.0, 0.0, [code], bins, clear_share=0.0)
    # reads of bin 0, with and without clear, next to events on bin 1
    for _ in range(100):
        await bench.step(bench.random_event([0], [1]), (0, 0, rng.randrange(2)))
    await bench.check_all()
    bench.report()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def clear_races(dut):
    """Clears in the cycles of events and reads of the cleared codes, and clears while a pass runs."""
    rng = random.Random(seed() + 3)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.step(ctrl=(1, 0))
    await bench.wait_pass(bench.codes * PAIRS + 4)
    codes, bins = hot_set(bench, 2)
    for _ in range(40):
        await traffic(bench, rng.randrange(5, 40), 0.9, 0.7, 0.0, 0.0, codes, bins)
        mask = sum(1 << code for code in rng.sample(codes, rng.randrange(1, len(codes) + 1)))
        await bench.step(bench.random_event(codes, bins), bench.random_read(codes, bins), mask)
        await traffic(bench, rng.randrange(1, 4), 1.0, 1.0, 0.05, 0.0, codes, bins)
    await bench.wait_pass(bench.codes * PAIRS * 2)
    await bench.check_all()
    bench.report()


@cocotb.test(timeout_time=30_000 * CLK_NS, timeout_unit="ns")
async def queue_full(dut):
    """Events back to back while a pass runs fill the queue, and reads still see them."""
    rng = random.Random(seed() + 4)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.step(ctrl=(1, 0))
    await bench.wait_pass(bench.codes * PAIRS + 4)
    codes, bins = hot_set(bench, 1)
    await bench.step(clear=(1 << bench.codes) - 1)
    taken = 0
    for _ in range(10):
        taken += (await bench.step(bench.random_event(codes, bins)))[0]
    if taken != 4:
        bench.fail(f"{taken} events taken into the queue during the pass, expected 4")
    for _ in range(60):
        await bench.step(bench.random_event(codes, bins), bench.random_read(codes, bins, 0.3))
    await bench.wait_pass(bench.codes * PAIRS * 2)
    await traffic(bench, 200, 1.0, 0.5, 0.0, 0.0, codes, bins)
    await bench.check_all()
    bench.report()


@cocotb.test(timeout_time=30_000 * CLK_NS, timeout_unit="ns")
async def filters(dut):
    """ENABLE and FILTER changes in every few cycles apply to the events taken from that cycle on."""
    rng = random.Random(seed() + 5)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.wait_pass(bench.codes * PAIRS + 4)
    codes, bins = hot_set(bench, 2)
    await traffic(bench, 1500, 0.9, 0.4, 0.0, 0.3, codes, bins)
    await bench.check_all()
    bench.report()


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def saturation(dut):
    """Counters stop at the top value, and a read with clear returns it and starts again from 0."""
    rng = random.Random(seed() + 6)
    bench = Bench(dut, rng)
    await bench.start()
    if bench.bits > 8:
        bench.fail(f"saturation needs a small build, this one has {bench.bits}-bit counters")
    await bench.step(ctrl=(1, 0))
    await bench.wait_pass(bench.codes * PAIRS + 4)
    top = (1 << bench.bits) - 1
    codes, bins = hot_set(bench, 2)
    await traffic(bench, 4 * top, 1.0, 0.0, 0.0, 0.0, codes[:1], bins[:1])
    if bench.model.counts[codes[0]][bins[0]] != top:
        bench.fail(f"the model did not reach saturation on code {codes[0]} bin {bins[0]}")
    await bench.read(codes[0], bins[0], 0)
    await traffic(bench, 3000, 0.9, 0.2, 0.001, 0.005, codes, bins, clear_share=0.2)
    await bench.check_all()
    bench.report()


DEFAULT_TESTS = ["reset_pass", "random_traffic", "same_word", "clear_races", "queue_full", "filters"]
SMALL_TESTS = ["reset_pass", "clear_races", "queue_full", "saturation"]
SMALL = {"Codes": 2, "CountBits": 4}


def run(name, sim=None, testcase=None, parameters=None, seed=53):
    kl_sim.run_cocotb(
        toplevel="tb_kl_hist",
        sources=SOURCES,
        test_module="test_kl_hist",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=seed,
        sim=sim,
        testcase=testcase,
        parameters=parameters,
        random_module="tb_kl_hist",
    )


@pytest.mark.unit
def test_kl_hist():
    run("default", testcase=DEFAULT_TESTS)


@pytest.mark.unit
def test_kl_hist_small():
    run("small", testcase=SMALL_TESTS, parameters=SMALL)


@pytest.mark.unit
def test_kl_hist_verilator():
    run("verilator", sim="verilator", testcase=DEFAULT_TESTS)


@pytest.mark.unit
def test_kl_hist_small_verilator():
    run("small_verilator", sim="verilator", testcase=SMALL_TESTS, parameters=SMALL)
