# Testbench of kl_intrinsic against the model's intrinsic costs and the passed-through symbol costs
import os
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import kl_sim
from klmodel import ems
from unit.kl_structs import ctl_beat, ctl_valid, pack_ctl, random_ctl

CLK_NS = 10
LANES = 16
BEATS = 16
LATENCY = 2
LLR_BITS = 8

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_intrinsic"
SOURCES = ["rtl/kl_intrinsic.f"]


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def pack_llr(llr):
    """llr: (16, 6) signed values -> the in_llr vector."""
    word = 0
    for lane in range(LANES):
        for bit in range(6):
            word |= (int(llr[lane][bit]) & 0xFF) << ((lane * 6 + bit) * LLR_BITS)
    return word


def pack_costs(four):
    """four: (16, 4) costs of one beat -> the in_cost vector."""
    word = 0
    for lane in range(LANES):
        for j in range(4):
            word |= int(four[lane][j]) << ((lane * 4 + j) * 8)
    return word


def unpack_costs(word):
    return [[(word >> ((lane * 4 + j) * 8)) & 0xFF for j in range(4)] for lane in range(LANES)]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_ctl.value = 0
    dut.in_llr.value = 0
    dut.in_costs.value = 0
    dut.in_cost.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_slots(dut, slots, rng, gap_chance=0.0, kinds=None):
    """Drive one slot per entry of slots, each a (16, 6) LLR array or, where kinds has
    "costs", a (16, 64) cost array, and return the (16, 64) costs of each slot as read at
    the outputs."""
    kinds = kinds or ["llr"] * len(slots)
    # the cost port's noise has its own generator, so the LLR-only runs drive what they always drove
    noise = random.Random(seed() + 100)
    schedule = []
    for index, llr in enumerate(slots):
        if index and rng.random() < gap_chance:
            schedule += [None] * rng.randrange(1, 5)
        schedule += [(index, beat) for beat in range(BEATS)]
    schedule += [None] * (LATENCY + 2)

    driven_ctl = []
    seen_ctl = []
    costs = np.full((len(slots), LANES, 64), -1, dtype=np.int64)
    slot = -1
    for step in schedule:
        await FallingEdge(dut.clk)
        out = int(dut.out_ctl.value)
        seen_ctl.append(out)
        if ctl_valid(out):
            beat = ctl_beat(out)
            slot += beat == 0
            for lane, four in enumerate(unpack_costs(int(dut.out_cost.value))):
                costs[slot, lane, 4 * beat : 4 * beat + 4] = four
        cost_flag = noise.randrange(2)
        cost_beat = rng_cost_beat(noise)
        if step is None:
            ctl = random_ctl(rng, 0, rng.randrange(BEATS))
            llr = rng_llr(rng)
        else:
            index, beat = step
            ctl = pack_ctl(1, beat, index % 24, 3 + index % 22, index % 16)
            # only beat 0 carries the LLRs and the kind, the other beats drive noise
            if kinds[index] == "costs":
                llr = rng_llr(noise)
                cost_beat = [row[4 * beat : 4 * beat + 4] for row in slots[index]]
            else:
                llr = slots[index] if beat == 0 else rng_llr(rng)
            if beat == 0:
                cost_flag = int(kinds[index] == "costs")
        dut.in_ctl.value = ctl
        dut.in_llr.value = pack_llr(llr)
        dut.in_costs.value = cost_flag
        dut.in_cost.value = pack_costs(cost_beat)
        driven_ctl.append(ctl)

    # the control word comes out exactly LATENCY cycles later
    for cycle in range(LATENCY, len(seen_ctl)):
        assert seen_ctl[cycle] == driven_ctl[cycle - LATENCY], f"cycle {cycle}: out_ctl {seen_ctl[cycle]:#x}"
    return costs


def rng_cost_beat(rng):
    return [[rng.randrange(256) for _ in range(4)] for _ in range(LANES)]


def rng_llr(rng):
    return [[rng.randint(-127, 127) for _ in range(6)] for _ in range(LANES)]


def check(slots, costs, kinds=None):
    kinds = kinds or ["llr"] * len(slots)
    for index in range(len(slots)):
        if kinds[index] == "costs":
            expected = np.asarray(slots[index], dtype=np.int64)
        else:
            expected = ems.intrinsic(np.asarray(slots[index], dtype=np.int64)[None])[0]
        for lane in range(LANES):
            assert np.array_equal(costs[index, lane], expected[lane]), (
                f"slot {index} ({kinds[index]}) lane {lane}: input {list(slots[index][lane])}\n"
                f"  got      {costs[index, lane].tolist()}\n  expected {expected[lane].tolist()}"
            )


@cocotb.test(timeout_time=3000 * CLK_NS, timeout_unit="ns")
async def random_llrs(dut):
    rng = random.Random(seed())
    await start(dut)
    slots = [rng_llr(rng) for _ in range(120)]
    check(slots, await run_slots(dut, slots, rng, gap_chance=0.3))


@cocotb.test(timeout_time=1000 * CLK_NS, timeout_unit="ns")
async def extreme_llrs(dut):
    rng = random.Random(seed() + 1)
    await start(dut)
    slots = [
        [[0] * 6] * LANES,
        [[127] * 6] * LANES,
        [[-127] * 6] * LANES,
        [[(-127, 127, 0)[(lane + bit) % 3] for bit in range(6)] for lane in range(LANES)],
        [[rng.choice((-127, -1, 0, 1, 127)) for _ in range(6)] for _ in range(LANES)],
        [[rng.choice((-127, 127)) for _ in range(6)] for _ in range(LANES)],
        [[-1 if (lane >> bit) & 1 else 1 for bit in range(6)] for lane in range(LANES)],
    ]
    costs = await run_slots(dut, slots, rng)
    check(slots, costs)
    # all-zero LLRs give the 64-way tie at cost 0
    assert not costs[0].any()


@cocotb.test(timeout_time=4000 * CLK_NS, timeout_unit="ns")
async def cost_pass_through(dut):
    """Symbol-cost and bit-LLR slots in random order, back to back and with gaps. A cost
    slot's beat b must come out as labels 4b to 4b + 3 of its costs, with the LLR path's
    latency."""
    rng = random.Random(seed() + 2)
    await start(dut)
    kinds = [rng.choice(("llr", "costs")) for _ in range(100)]
    kinds[:4] = ["costs", "costs", "llr", "costs"]
    slots = []
    for kind in kinds:
        if kind == "llr":
            slots.append(rng_llr(rng))
        else:
            corner = rng.random()
            if corner < 0.1:
                slots.append([[rng.choice((0, 255)) for _ in range(64)] for _ in range(LANES)])
            else:
                slots.append([[rng.randrange(256) for _ in range(64)] for _ in range(LANES)])
    check(slots, await run_slots(dut, slots, rng, gap_chance=0.3, kinds=kinds), kinds)


def run(name, sim=None):
    kl_sim.run_cocotb(
        toplevel="kl_intrinsic",
        sources=SOURCES,
        test_module="test_kl_intrinsic",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=11,
        sim=sim,
    )


@pytest.mark.unit
def test_kl_intrinsic():
    run("default")


@pytest.mark.unit
def test_kl_intrinsic_verilator():
    run("verilator", sim="verilator")
