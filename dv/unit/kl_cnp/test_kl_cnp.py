# Testbench of kl_cnp: reservations, fixed output times and bit-exact messages against klmodel.ems
import itertools
import os
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import kl_sim
from klmodel import ems

CLK_NS = 10
LANES = 16
MSG_LEN = 16
ECN_CYCLES = 19
PAIR_BITS = 14
FOUND_BITS = 5
RW_BITS = 5
KIND_EMS = 0
LEAD = int(os.environ.get("KL_CNP_LEAD", "32"))
MIN_DC = 3
MAX_DC = 12

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_cnp"
SOURCES = ["rtl/kl_cnp.f"]


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def out_start(dc, edge):
    """Cycle of output edge's first beat after the row's first input beat, as
    kl_cnp_out_start gives it ("Klatovy-LDPC design", section "Check-node processor")."""
    ready_f = {0: MSG_LEN}
    for k in range(1, dc - 1):
        ready_f[k] = 2 * MSG_LEN + ECN_CYCLES * k
    ready_b = {dc - 1: MSG_LEN * dc}
    for k in range(1, dc - 1):
        ready_b[k] = MSG_LEN * dc + ECN_CYCLES * (dc - 1 - k)
    ready_out = {dc - 1: ready_f[dc - 2], 0: ready_b[1]}
    merge_done = 0
    for k in range(dc - 2, 0, -1):
        merge_done = max(merge_done, ready_f[k - 1], ready_b[k + 1]) + ECN_CYCLES
        ready_out[k] = merge_done
    # back to back in descending edge order, on 16-cycle boundaries, edge 0 last
    last = max(-(-(ready_out[k] + MSG_LEN * k) // MSG_LEN) * MSG_LEN for k in range(dc))
    return last - MSG_LEN * edge


def row_period(dc):
    """Shortest distance between rows of one weight: the input and the output port
    each carry one message per 16 cycles, and a row's outputs span from its first to
    its last output slot."""
    span = out_start(dc, 0) + MSG_LEN - out_start(dc, dc - 1)
    return max(MSG_LEN * dc, span)


# message kinds of the lanes' inputs
def subspace(rng):
    """16 symbols closed under XOR, so ECN candidates collide and lists come up short."""
    while True:
        basis = [rng.randrange(1, 64) for _ in range(4)]
        span = {0}
        for vector in basis:
            span |= {value ^ vector for value in span}
        if len(span) == MSG_LEN:
            return sorted(span)


def make_message(rng, kind, space):
    if kind == "zero":
        return rng.sample(range(64), MSG_LEN), [0] * MSG_LEN
    if kind == "short":
        syms = list(space)
        rng.shuffle(syms)
        return syms, sorted([0] + [rng.randrange(6) for _ in range(MSG_LEN - 1)])
    if kind == "saturate":
        return rng.sample(range(64), MSG_LEN), sorted([0] + [rng.randrange(256) for _ in range(MSG_LEN - 1)])
    if kind == "steep":
        # one clear favourite: every sum of two other entries passes 255
        return rng.sample(range(64), MSG_LEN), sorted([0] + [rng.randrange(128, 256) for _ in range(MSG_LEN - 1)])
    return rng.sample(range(64), MSG_LEN), sorted([0] + [rng.randrange(48) for _ in range(MSG_LEN - 1)])


class Row:
    def __init__(self, index, dc, rng, kinds=("random",), offset=None):
        self.index = index
        self.dc = dc
        self.tag = index % 16
        self.offset = rng.randrange(256) if offset is None else offset
        self.sym = np.zeros((LANES, dc, MSG_LEN), dtype=np.int64)
        self.cost = np.zeros((LANES, dc, MSG_LEN), dtype=np.int64)
        for lane in range(LANES):
            kind = rng.choice(kinds)
            space = subspace(rng)
            for edge in range(dc):
                self.sym[lane, edge], self.cost[lane, edge] = make_message(rng, kind, space)
        self.out_sym, self.out_cost, self.out_found = ems.check_node(self.sym, self.cost, self.offset)
        self.accept = None
        self.t0 = None
        self.beats_seen = 0


# kl_lane_ctl_t from the top bit down: valid, beat, edge_idx, dc, tag
DC_SHIFT = 4
EDGE_SHIFT = DC_SHIFT + RW_BITS
BEAT_SHIFT = EDGE_SHIFT + RW_BITS
VALID_SHIFT = BEAT_SHIFT + 4
RW_MASK = (1 << RW_BITS) - 1


def pack_ctl(valid, beat, edge_idx, dc, tag):
    return (int(valid) << VALID_SHIFT) | (beat << BEAT_SHIFT) | (edge_idx << EDGE_SHIFT) | (dc << DC_SHIFT) | tag


def unpack_ctl(word):
    return (
        (word >> VALID_SHIFT) & 1,
        (word >> BEAT_SHIFT) & 15,
        (word >> EDGE_SHIFT) & RW_MASK,
        (word >> DC_SHIFT) & RW_MASK,
        word & 15,
    )


def pack_pairs(syms, costs):
    word = 0
    for lane in range(LANES):
        word |= ((int(syms[lane]) << 8) | int(costs[lane])) << (lane * PAIR_BITS)
    return word


def unpack_pairs(word):
    pairs = [(word >> (lane * PAIR_BITS)) & 0x3FFF for lane in range(LANES)]
    return [pair >> 8 for pair in pairs], [pair & 0xFF for pair in pairs]


def unpack_found(word):
    return [(word >> (lane * FOUND_BITS)) & 0x1F for lane in range(LANES)]


class Bench:
    def __init__(self, dut, rng, lead=LEAD):
        self.dut = dut
        self.rng = rng
        self.lead = lead
        self.cycle = 0
        self.inputs = {}
        self.expected = {}
        self.rows = []
        self.refused = 0
        self.idle_dc = 0
        self.kind = getattr(dut, "rsv_kind", None)

    async def reset(self):
        dut = self.dut
        # a falling reset edge clears the control state before the first clock edge
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        dut.rsv_valid.value = 0
        dut.rsv_dc.value = 0
        if self.kind is not None:
            self.kind.value = KIND_EMS
        dut.in_ctl.value = 0
        dut.in_pair.value = 0
        dut.in_offset.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def restart(self):
        """Reset again with the clock running."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rsv_valid.value = 0
        dut.in_ctl.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def schedule(self, row, cycle):
        row.accept = cycle
        row.t0 = cycle + self.lead
        for edge in range(row.dc):
            for beat in range(MSG_LEN):
                when = row.t0 + MSG_LEN * edge + beat
                assert when not in self.inputs, f"row {row.index}: input slot {when} already taken"
                self.inputs[when] = (row, edge, beat)
        for edge in range(row.dc):
            start = row.t0 + out_start(row.dc, edge)
            for beat in range(MSG_LEN):
                assert start + beat not in self.expected, f"row {row.index}: output slot {start + beat} taken twice"
                self.expected[start + beat] = (row, edge, beat)

    def drive(self, request):
        dut = self.dut
        rng = self.rng
        if request is not None:
            dut.rsv_valid.value = 1
            dut.rsv_dc.value = request.dc
        else:
            dut.rsv_valid.value = 0
            self.idle_dc = rng.randrange(16)
            dut.rsv_dc.value = self.idle_dc
        slot = self.inputs.pop(self.cycle, None)
        if slot is None:
            dut.in_ctl.value = pack_ctl(0, rng.randrange(16), rng.randrange(RW_MASK + 1), rng.randrange(RW_MASK + 1), rng.randrange(16))
            dut.in_pair.value = rng.getrandbits(LANES * PAIR_BITS)
            dut.in_offset.value = rng.randrange(256)
            return
        row, edge, beat = slot
        dut.in_ctl.value = pack_ctl(1, beat, edge, row.dc, row.tag)
        dut.in_pair.value = pack_pairs(row.sym[:, edge, beat], row.cost[:, edge, beat])
        dut.in_offset.value = row.offset if edge == 0 and beat == 0 else rng.randrange(256)

    def check(self):
        dut = self.dut
        valid, beat, edge, dc, tag = unpack_ctl(int(dut.out_ctl.value))
        slot = self.expected.pop(self.cycle, None)
        if slot is None:
            assert not valid, f"cycle {self.cycle}: output beat {beat} of edge {edge} where none is due"
            return
        row, want_edge, want_beat = slot
        assert valid, f"cycle {self.cycle}: row {row.index} edge {want_edge} beat {want_beat} missing"
        assert (beat, edge, dc, tag) == (want_beat, want_edge, row.dc, row.tag), (
            f"cycle {self.cycle}: row {row.index} control beat {beat} edge {edge} dc {dc} tag {tag}, "
            f"expected beat {want_beat} edge {want_edge} dc {row.dc} tag {row.tag}"
        )
        syms, costs = unpack_pairs(int(dut.out_pair.value))
        found = unpack_found(int(dut.out_found.value))
        want_syms = row.out_sym[:, want_edge, want_beat].tolist()
        want_costs = row.out_cost[:, want_edge, want_beat].tolist()
        want_found = row.out_found[:, want_edge].tolist()
        assert (syms, costs, found) == (want_syms, want_costs, want_found), (
            f"cycle {self.cycle}: row {row.index} (dc {row.dc}, offset {row.offset}) edge {want_edge} beat {want_beat}\n"
            f"  symbols {syms}\n  expected {want_syms}\n  costs {costs}\n  expected {want_costs}\n"
            f"  found {found}\n  expected {want_found}"
        )
        row.beats_seen += 1

    async def run(self, rows, offers, strict=False, budget=None):
        """Reserve rows in order, each offered from its cycle in `offers` on and held
        until accepted (strict: it must be accepted in that cycle), and check every
        output until the last row has left."""
        self.rows += rows
        queue = list(zip(rows, offers))
        if budget is None:
            budget = max(offers) + sum(row_period(row.dc) for row in rows) + 2 * self.lead + 600
        while queue or self.expected or self.inputs:
            assert self.cycle < budget, f"watchdog: {len(queue)} rows waiting, cycle {self.cycle}"
            await FallingEdge(self.dut.clk)
            request = queue[0][0] if queue and self.cycle >= queue[0][1] else None
            self.drive(request)
            await ReadOnly()
            self.check()
            if request is not None:
                if int(self.dut.rsv_ready.value):
                    self.schedule(request, self.cycle)
                    queue.pop(0)
                else:
                    assert not strict, f"cycle {self.cycle}: row {request.index} (dc {request.dc}) refused"
                    self.refused += 1
            elif not MIN_DC <= self.idle_dc <= MAX_DC:
                assert not int(self.dut.rsv_ready.value), f"cycle {self.cycle}: ready for weight {self.idle_dc}"
            self.cycle += 1
        for row in rows:
            assert row.beats_seen == row.dc * MSG_LEN, f"row {row.index}: {row.beats_seen} output beats"
        return [row.accept for row in rows]


def rows_of(rng, first, weights, kinds=("random",), offset=None):
    return [Row(first + index, dc, rng, kinds, offset) for index, dc in enumerate(weights)]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def back_to_back(dut):
    """Random rows of weights 3, 4 and 12, reserved as fast as the CNP accepts them."""
    rng = random.Random(seed())
    bench = Bench(dut, rng)
    await bench.reset()
    for dc, count in ((4, 8), (3, 8), (12, 5)):
        rows = rows_of(rng, len(bench.rows), [dc] * count)
        accepts = await bench.run(rows, [bench.cycle] * count)
        intervals = {b - a for a, b in zip(accepts, accepts[1:])}
        assert intervals == {row_period(dc)}, f"dc {dc}: row intervals {sorted(intervals)}, expected {row_period(dc)}"
        dut._log.info("dc %d: %d rows, one every %d cycles", dc, count, row_period(dc))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def weight4_every_64(dut):
    """Weight-4 rows offered every 64 cycles are each accepted in the cycle offered."""
    rng = random.Random(seed() + 1)
    bench = Bench(dut, rng)
    await bench.reset()
    rows = rows_of(rng, 0, [4] * 10)
    await bench.run(rows, [5 + 64 * index for index in range(10)], strict=True)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def weight12_every_192(dut):
    """Weight-12 rows offered every 192 cycles are each accepted in the cycle offered."""
    rng = random.Random(seed() + 2)
    bench = Bench(dut, rng)
    await bench.reset()
    rows = rows_of(rng, 0, [12] * 4)
    await bench.run(rows, [5 + 192 * index for index in range(4)], strict=True)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def weight12_then_weight3(dut):
    """A weight-3 row right behind a weight-12 row waits until its own outputs fit
    after the weight-12 row's last output, then both keep their fixed times."""
    rng = random.Random(seed() + 3)
    bench = Bench(dut, rng)
    await bench.reset()
    rows = rows_of(rng, 0, [12, 3, 3, 12, 4])
    accepts = await bench.run(rows, [3] * len(rows))
    # the weight-3 row's first output (64) must follow the weight-12 row's last (416 + 16)
    delay = out_start(12, 0) + MSG_LEN - out_start(3, 2)
    assert accepts[1] - accepts[0] == delay, f"weight-3 row accepted {accepts[1] - accepts[0]} cycles later"
    assert accepts[2] - accepts[1] == row_period(3)
    assert bench.refused >= delay - 1


@cocotb.test(timeout_time=400, timeout_unit="us")
async def duplicates_and_short_lists(dut):
    """Inputs from 16-symbol subspaces, so candidates repeat and lists end early."""
    rng = random.Random(seed() + 4)
    bench = Bench(dut, rng)
    await bench.reset()
    rows = rows_of(rng, 0, [3, 4, 5, 8, 12, 6, 9], kinds=("short",), offset=None)
    rows += rows_of(rng, len(rows), [7, 10, 11], kinds=("short", "random"))
    await bench.run(rows, [0] * len(rows))
    found = np.concatenate([row.out_found.reshape(-1) for row in rows])
    short = int((found < MSG_LEN).sum())
    assert short > len(found) // 2, f"only {short} of {len(found)} outputs have a short list"
    assert found.min() <= 10, f"shortest list {found.min()}"
    dut._log.info("%d of %d outputs short, shortest %d", short, len(found), found.min())


@cocotb.test(timeout_time=200, timeout_unit="us")
async def zero_costs(dut):
    """Every input cost 0, as for punctured symbols: 64-way ties everywhere."""
    rng = random.Random(seed() + 5)
    bench = Bench(dut, rng)
    await bench.reset()
    rows = rows_of(rng, 0, [3, 12, 4, 6], kinds=("zero",))
    await bench.run(rows, [0] * len(rows))
    assert all((row.out_cost == 0).all() for row in rows)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def random_mix(dut):
    """Random weights, gaps, offsets and message kinds, with the input and offset
    lines toggling between rows."""
    rng = random.Random(seed() + 6)
    bench = Bench(dut, rng)
    await bench.reset()
    weights = [rng.randrange(MIN_DC, MAX_DC + 1) for _ in range(24)]
    rows = rows_of(rng, 0, weights, kinds=("random", "short", "saturate", "steep", "zero"))
    offers = []
    when = 0
    for _ in rows:
        when += rng.choice([0, 0, 1, rng.randrange(300)])
        offers.append(when)
    await bench.run(rows, offers)
    dut._log.info("%d rows, %d refused cycles", len(rows), bench.refused)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def sparse_rows(dut):
    """Rows far apart, the first long after reset, so that every row runs alone and
    each row store is first used after it has sat idle for longer than any row lives."""
    rng = random.Random(seed() + 7)
    bench = Bench(dut, rng)
    await bench.reset()
    weights = [12, 12, 3, 12, 8, 4, 11, 12]
    rows = rows_of(rng, 0, weights, kinds=("random", "short"))
    offers = []
    when = 700
    for _ in rows:
        offers.append(when)
        when += rng.choice([440, 450, 520, 700, 900])
    accepts = await bench.run(rows, offers, strict=True, budget=when + 800)
    assert accepts == offers


@cocotb.test(timeout_time=400, timeout_unit="us")
async def first_use_of_each_store(dut):
    """The second row is reserved at every cycle around the forward unit's start age,
    counted from reset, and the first row a few cycles after reset. Its store is then
    taken for the first time just as an age counted up from reset would pass the start."""
    rng = random.Random(seed() + 8)
    forward_age = 2 * MSG_LEN - 3 + LEAD
    clock_started = False
    for first, gap in itertools.product((0, 4, 8), range(forward_age - 10, forward_age + 6)):
        bench = Bench(dut, rng)
        if clock_started:
            await bench.restart()
        else:
            await bench.reset()
            clock_started = True
        rows = rows_of(rng, 0, [3, 3, 3])
        await bench.run(rows, [first, gap, gap])


MAIN_TESTS = [
    "back_to_back",
    "weight4_every_64",
    "weight12_then_weight3",
    "duplicates_and_short_lists",
    "zero_costs",
    "random_mix",
    "sparse_rows",
]


def run(name, sim=None, testcase=None, lead=None):
    kl_sim.run_cocotb(
        toplevel="kl_cnp",
        sources=SOURCES,
        test_module="test_kl_cnp",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=7,
        parameters={} if lead is None else {"Lead": lead},
        testcase=testcase,
        sim=sim,
        timeout_s=1800,
        extra_env={} if lead is None else {"KL_CNP_LEAD": lead},
    )


@pytest.mark.unit
def test_kl_cnp():
    run("default", testcase=MAIN_TESTS)


@pytest.mark.unit
def test_kl_cnp_verilator():
    run("verilator", sim="verilator", testcase=MAIN_TESTS)


@pytest.mark.unit
def test_kl_cnp_lead33():
    """The lead time that the layer scheduler uses."""
    run("lead33", testcase=MAIN_TESTS, lead=33)


@pytest.mark.unit
def test_kl_cnp_weight12_every_192():
    run("weight12_192", testcase="weight12_every_192")


@pytest.mark.unit
def test_kl_cnp_first_use():
    run("first_use", testcase="first_use_of_each_store")
