# Testbench of kl_perm, exhaustive over symbol and coefficient in both directions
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
from klmodel import gf
from unit.kl_structs import random_ctl

CLK_NS = 10
LANES = 16
BEATS = 16
LATENCY = 2
PAIR_BITS = 14
FOUND_BITS = 5

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_perm"
SOURCES = ["rtl/kl_perm.f"]

GF64 = galois.GF(2**6, irreducible_poly="x^6 + x + 1")


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def pack_pairs(syms, costs):
    word = 0
    for lane in range(LANES):
        word |= ((int(syms[lane]) << 8) | int(costs[lane])) << (lane * PAIR_BITS)
    return word


def unpack_pairs(word):
    pairs = [(word >> (lane * PAIR_BITS)) & 0x3FFF for lane in range(LANES)]
    return [pair >> 8 for pair in pairs], [pair & 0xFF for pair in pairs]


def pack_found(found):
    return sum(int(value) << (lane * FOUND_BITS) for lane, value in enumerate(found))


def unpack_found(word):
    return [(word >> (lane * FOUND_BITS)) & 0x1F for lane in range(LANES)]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("mul_in_ctl", "mul_in_pair", "mul_in_coef", "div_in_ctl", "div_in_pair", "div_in_found", "div_in_coef"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def work_list(coefs, rng):
    """One beat per entry: (coef, 16 symbols, 16 costs, 16 found counts), covering every
    symbol with every coefficient."""
    beats = []
    for coef in coefs:
        symbols = list(range(64))
        rng.shuffle(symbols)
        for chunk in range(4):
            beats.append(
                (
                    coef,
                    symbols[16 * chunk : 16 * chunk + 16],
                    [rng.randrange(256) for _ in range(LANES)],
                    [rng.randrange(1, 17) for _ in range(LANES)],
                )
            )
    return beats


def idle_beat(rng):
    return (rng.randrange(1, 64), [rng.randrange(64) for _ in range(LANES)], [rng.randrange(256) for _ in range(LANES)], [0] * LANES)


@cocotb.test(timeout_time=1500 * CLK_NS, timeout_unit="ns")
async def exhaustive(dut):
    rng = random.Random(seed())
    await start(dut)
    mul_coefs = list(range(64))
    div_coefs = list(range(1, 64))
    rng.shuffle(mul_coefs)
    rng.shuffle(div_coefs)
    mul_beats = work_list(mul_coefs, rng)
    div_beats = work_list(div_coefs, rng)
    cycles = max(len(mul_beats), len(div_beats)) + LATENCY + 1

    driven = {"mul": [], "div": []}
    seen = {"mul": [], "div": []}
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        for side in ("mul", "div"):
            out_ctl = int(getattr(dut, f"{side}_out_ctl").value)
            syms, costs = unpack_pairs(int(getattr(dut, f"{side}_out_pair").value))
            found = unpack_found(int(dut.div_out_found.value)) if side == "div" else None
            seen[side].append((out_ctl, syms, costs, found))

        for side, beats in (("mul", mul_beats), ("div", div_beats)):
            valid = cycle < len(beats)
            coef, syms, costs, found = beats[cycle] if valid else idle_beat(rng)
            ctl = random_ctl(rng, valid, cycle % BEATS)
            getattr(dut, f"{side}_in_ctl").value = ctl
            getattr(dut, f"{side}_in_pair").value = pack_pairs(syms, costs)
            getattr(dut, f"{side}_in_coef").value = coef
            if side == "div":
                dut.div_in_found.value = pack_found(found)
            driven[side].append((ctl, coef, syms, costs, found))

    checked = 0
    for side, beats in (("mul", mul_beats), ("div", div_beats)):
        for cycle in range(len(driven[side]) - LATENCY):
            ctl, coef, syms, costs, found = driven[side][cycle]
            out_ctl, out_syms, out_costs, out_found = seen[side][cycle + LATENCY]
            assert out_ctl == ctl, f"{side} cycle {cycle}: ctl {out_ctl:#x}, expected {ctl:#x}"
            if cycle >= len(beats):
                continue
            if side == "mul":
                expected = gf.mul(syms, coef)
                reference = GF64(syms) * GF64(coef)
            else:
                expected = gf.div(syms, coef)
                reference = GF64(syms) / GF64(coef)
                assert out_found == found, f"div cycle {cycle}: found {out_found}, expected {found}"
            assert np.array_equal(expected, np.asarray(reference)), "model and galois disagree"
            assert out_syms == expected.tolist(), (
                f"{side} cycle {cycle} coef {coef}: symbols {syms}\n  got {out_syms}\n  expected {expected.tolist()}"
            )
            assert out_costs == costs, f"{side} cycle {cycle}: costs changed"
            checked += LANES
    assert checked == 64 * 64 + 64 * 63
    dut._log.info("%d products and quotients checked", checked)


def run(name, sim=None):
    kl_sim.run_cocotb(
        toplevel="kl_perm",
        sources=SOURCES,
        test_module="test_kl_perm",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=5,
        sim=sim,
    )


@pytest.mark.unit
def test_kl_perm():
    run("default")


@pytest.mark.unit
def test_kl_perm_verilator():
    run("verilator", sim="verilator")
