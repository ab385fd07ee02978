# Testbench of kl_intrinsic against the model's intrinsic costs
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


def unpack_costs(word):
    return [[(word >> ((lane * 4 + j) * 8)) & 0xFF for j in range(4)] for lane in range(LANES)]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_ctl.value = 0
    dut.in_llr.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_slots(dut, slots, rng, gap_chance=0.0):
    """Drive one slot per entry of slots, each a (16, 6) LLR array, and return the
    (16, 64) costs of each slot as read at the outputs."""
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
        if step is None:
            ctl = random_ctl(rng, 0, rng.randrange(BEATS))
            llr = rng_llr(rng)
        else:
            index, beat = step
            ctl = pack_ctl(1, beat, index % 24, 3 + index % 22, index % 16)
            # only beat 0 carries the LLRs, the other beats drive noise
            llr = slots[index] if beat == 0 else rng_llr(rng)
        dut.in_ctl.value = ctl
        dut.in_llr.value = pack_llr(llr)
        driven_ctl.append(ctl)

    # the control word comes out exactly LATENCY cycles later
    for cycle in range(LATENCY, len(seen_ctl)):
        assert seen_ctl[cycle] == driven_ctl[cycle - LATENCY], f"cycle {cycle}: out_ctl {seen_ctl[cycle]:#x}"
    return costs


def rng_llr(rng):
    return [[rng.randint(-127, 127) for _ in range(6)] for _ in range(LANES)]


def check(slots, costs):
    expected = ems.intrinsic(np.asarray(slots, dtype=np.int64))
    for index in range(len(slots)):
        for lane in range(LANES):
            assert np.array_equal(costs[index, lane], expected[index, lane]), (
                f"slot {index} lane {lane}: llr {list(slots[index][lane])}\n"
                f"  got      {costs[index, lane].tolist()}\n  expected {expected[index, lane].tolist()}"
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
