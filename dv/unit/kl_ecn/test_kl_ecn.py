# Testbench of kl_ecn against klmodel.ems.ecn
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
MSG_LEN = 16
ECN_CYCLES = 19
PAIR_BITS = 14
FOUND_BITS = 5

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_ecn"
SOURCES = ["rtl/kl_pkg.sv", "rtl/kl_cnp_pkg.sv", "rtl/kl_ecn.sv"]


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def pack_message(sym, cost):
    word = 0
    for index in range(MSG_LEN):
        word |= ((int(sym[index]) << 8) | int(cost[index])) << (index * PAIR_BITS)
    return word


def unpack_result(word):
    found = word & ((1 << FOUND_BITS) - 1)
    pairs = [(word >> (FOUND_BITS + index * PAIR_BITS)) & 0x3FFF for index in range(MSG_LEN)]
    return [pair >> 8 for pair in pairs], [pair & 0xFF for pair in pairs], found


def random_message(rng, symbols=range(64), spread=40, top=255):
    """Distinct symbols, costs sorted from 0, as a VN message after the permutation."""
    sym = rng.sample(list(symbols), MSG_LEN)
    cost = sorted([0] + [min(top, rng.randrange(spread + 1)) for _ in range(MSG_LEN - 1)])
    return sym, cost


def operand_sets(rng):
    """(u, v, offset) triples: random, duplicate-heavy, all-zero, saturating."""
    cases = []
    for _ in range(60):
        cases.append((random_message(rng), random_message(rng), rng.randrange(256)))
    # symbols from one 16-element subspace, so the XORs collide and lists come up short
    for _ in range(60):
        low = range(16)
        cases.append((random_message(rng, low), random_message(rng, low, spread=8), rng.randrange(40)))
    for _ in range(20):
        base = rng.choice([0, 16, 32, 48])
        sub = range(base, base + 16) if rng.random() < 0.5 else range(16)
        cases.append((random_message(rng, sub, spread=3), random_message(rng, range(16), spread=3), rng.randrange(4)))
    # every cost 0: 64-way ties
    for _ in range(10):
        u = (rng.sample(range(64), MSG_LEN), [0] * MSG_LEN)
        v = (rng.sample(range(64), MSG_LEN), [0] * MSG_LEN)
        cases.append((u, v, rng.randrange(256)))
    # large costs, sums saturate at 255
    for _ in range(20):
        cases.append((random_message(rng, spread=255), random_message(rng, spread=255), rng.randrange(256)))
    for _ in range(20):
        u = (rng.sample(range(64), MSG_LEN), sorted([0] + [rng.randrange(128, 256) for _ in range(MSG_LEN - 1)]))
        v = (rng.sample(range(64), MSG_LEN), sorted([0] + [rng.randrange(128, 256) for _ in range(MSG_LEN - 1)]))
        cases.append((u, v, rng.randrange(256)))
    return cases


async def start(dut):
    # a falling reset edge clears the control state before the first clock edge
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.start.value = 0
    dut.u_pair.value = 0
    dut.v_pair.value = 0
    dut.offset.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def run_cases(dut, cases, gaps):
    """Load each case, `gap` cycles after the previous result (0 = back to back), and
    check the result and the cycle it appears in."""
    cycle = 0
    budget = len(cases) * (ECN_CYCLES + max(gaps) + 2) + 10
    pending = []
    expected = []
    for (u, v, offset) in cases:
        sym, cost, found = ems.ecn(u[0], u[1], v[0], v[1], offset)
        expected.append((sym.tolist(), cost.tolist(), int(found)))
    index = 0
    next_load = 0
    checked = 0
    while checked < len(cases):
        assert cycle < budget, f"watchdog: {checked} of {len(cases)} results after {cycle} cycles"
        await ReadOnly()
        if int(dut.done.value):
            assert pending and pending[0][0] == cycle, f"cycle {cycle}: unexpected done, loads {pending[:1]}"
            load_cycle, case_index = pending.pop(0)
            got = unpack_result(int(dut.result.value))
            want = expected[case_index]
            assert got == want, (
                f"case {case_index}: u {cases[case_index][0]} v {cases[case_index][1]} offset {cases[case_index][2]}\n"
                f"  got      {got}\n  expected {want}"
            )
            checked += 1
        elif pending:
            assert pending[0][0] != cycle, f"cycle {cycle}: result of case {pending[0][1]} missing"
        await FallingEdge(dut.clk)
        load = index < len(cases) and cycle >= next_load
        dut.start.value = int(load)
        if load:
            u, v, offset = cases[index]
            dut.u_pair.value = pack_message(*u)
            dut.v_pair.value = pack_message(*v)
            dut.offset.value = offset
            pending.append((cycle + 1 + ECN_CYCLES, index))
            next_load = cycle + ECN_CYCLES + gaps[index % len(gaps)]
            index += 1
        else:
            dut.u_pair.value = random.getrandbits(PAIR_BITS * MSG_LEN)
            dut.v_pair.value = random.getrandbits(PAIR_BITS * MSG_LEN)
        cycle += 1
    return checked


@cocotb.test(timeout_time=200, timeout_unit="us")
async def back_to_back(dut):
    """Operations loaded in the cycle the previous result appears."""
    rng = random.Random(seed())
    random.seed(seed())
    await start(dut)
    cases = operand_sets(rng)
    checked = await run_cases(dut, cases, gaps=[0])
    short = sum(1 for (u, v, o) in cases if int(ems.ecn(u[0], u[1], v[0], v[1], o)[2]) < MSG_LEN)
    assert short >= 40, f"only {short} cases with a short list"
    dut._log.info("%d results checked, %d with fillers", checked, short)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def with_gaps(dut):
    """Idle cycles between operations, with the operand inputs toggling meanwhile."""
    rng = random.Random(seed() + 1)
    random.seed(seed() + 1)
    await start(dut)
    cases = operand_sets(rng)[::3]
    checked = await run_cases(dut, cases, gaps=[1, 5, 0, 23, 2])
    dut._log.info("%d results checked", checked)


def run(name, sim=None):
    kl_sim.run_cocotb(
        toplevel="kl_ecn",
        sources=SOURCES,
        test_module="test_kl_ecn",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=3,
        sim=sim,
    )


@pytest.mark.unit
def test_kl_ecn():
    run("default")


@pytest.mark.unit
def test_kl_ecn_verilator():
    run("verilator", sim="verilator")
