# Testbench of kl_ram_sp in the flop and macro builds
import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import kl_sim

CLK_NS = 10
CYCLES = 3000

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_ram_sp"
SOURCES = ["rtl/kl_pkg.sv", "rtl/kl_ram_pkg.sv", "rtl/kl_ram_sp.sv"]
MACRO_SOURCES = ["rtl/kl_pkg.sv", "rtl/kl_ram_pkg.sv", "rtl/ram_models.f", "rtl/kl_ram_sp.sv"]


def shape(dut):
    return int(dut.Words.value), int(dut.Width.value)


async def start(dut):
    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start(start_high=False))
    await RisingEdge(dut.clk)


@cocotb.test(timeout_time=(CYCLES + 100) * CLK_NS, timeout_unit="ns")
async def random_access(dut):
    words, width = shape(dut)
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    await start(dut)
    mem = {}
    expected = None
    checked = 0

    for _ in range(CYCLES):
        en = rng.random() < 0.8
        we = rng.random() < 0.5
        addr = rng.randrange(words)
        data = rng.getrandbits(width)
        dut.en.value = int(en)
        dut.we.value = int(we)
        dut.addr.value = addr
        dut.wdata.value = data
        await RisingEdge(dut.clk)

        # model update for this edge
        if en and we:
            mem[addr] = data
        elif en:
            expected = mem.get(addr)
        await FallingEdge(dut.clk)
        if expected is not None:
            assert int(dut.rdata.value) == expected, f"rdata {int(dut.rdata.value):#x}, expected {expected:#x}"
            checked += 1

    dut._log.info("%d reads checked", checked)
    assert checked > CYCLES // 4


@cocotb.test(timeout_time=200 * CLK_NS, timeout_unit="ns")
async def read_holds(dut):
    words, width = shape(dut)
    await start(dut)
    low, high = 1, words - 1
    values = {low: (1 << width) - 1, high: 0x5A5A5A5A % (1 << width)}

    for addr, value in values.items():
        dut.en.value = 1
        dut.we.value = 1
        dut.addr.value = addr
        dut.wdata.value = value
        await RisingEdge(dut.clk)

    dut.we.value = 0
    dut.addr.value = high
    await RisingEdge(dut.clk)

    # write elsewhere and idle, the read word stays
    dut.we.value = 1
    dut.addr.value = low
    dut.wdata.value = 0
    await RisingEdge(dut.clk)
    dut.en.value = 0
    for _ in range(5):
        await FallingEdge(dut.clk)
        assert int(dut.rdata.value) == values[high]


def run(name, sources, words, width, defines=None):
    kl_sim.run_cocotb(
        toplevel="kl_ram_sp",
        sources=sources,
        test_module="test_kl_ram_sp",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=7,
        parameters={"Words": words, "Width": width},
        defines=defines,
    )


@pytest.mark.unit
@pytest.mark.parametrize("words,width", [(24, 48), (768, 229)])
def test_kl_ram_sp_flop(words, width):
    run(f"flop_{words}x{width}", SOURCES, words, width)


@pytest.mark.unit
@pytest.mark.parametrize("words,width", [(768, 229), (300, 20), (64, 100), (2048, 39), (24, 48)])
def test_kl_ram_sp_macro(words, width):
    run(f"macro_{words}x{width}", MACRO_SOURCES, words, width, {"KL_ASAP7_MACROS": None})
