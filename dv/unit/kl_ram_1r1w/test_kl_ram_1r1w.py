# Testbench of kl_ram_1r1w in the flop and macro builds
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
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_ram_1r1w"
SOURCES = ["rtl/kl_pkg.sv", "rtl/kl_ram_pkg.sv", "rtl/kl_ram_1r1w.sv"]
MACRO_SOURCES = ["rtl/kl_pkg.sv", "rtl/kl_ram_pkg.sv", "rtl/ram_models.f", "rtl/kl_ram_1r1w.sv"]


def shape(dut):
    return int(dut.Words.value), int(dut.Width.value)


async def start(dut):
    dut.rd_en.value = 0
    dut.rd_addr.value = 0
    dut.wr_en.value = 0
    dut.wr_addr.value = 0
    dut.wr_data.value = 0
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
    collisions = 0

    for _ in range(CYCLES):
        rd_en = rng.random() < 0.6
        wr_en = rng.random() < 0.6
        rd_addr = rng.randrange(words)
        wr_addr = rd_addr if rng.random() < 0.2 else rng.randrange(words)
        data = rng.getrandbits(width)
        dut.rd_en.value = int(rd_en)
        dut.rd_addr.value = rd_addr
        dut.wr_en.value = int(wr_en)
        dut.wr_addr.value = wr_addr
        dut.wr_data.value = data
        await RisingEdge(dut.clk)

        # the read sees the word as it was before this edge's write
        if rd_en:
            expected = mem.get(rd_addr)
            if wr_en and wr_addr == rd_addr and expected is not None:
                collisions += 1
        if wr_en:
            mem[wr_addr] = data
        await FallingEdge(dut.clk)
        if expected is not None:
            assert int(dut.rd_data.value) == expected, (
                f"rd_data {int(dut.rd_data.value):#x}, expected {expected:#x}"
            )
            checked += 1

    dut._log.info("%d reads checked, %d read-write collisions", checked, collisions)
    assert checked > CYCLES // 4
    assert collisions > 0


@cocotb.test(timeout_time=200 * CLK_NS, timeout_unit="ns")
async def read_holds(dut):
    words, width = shape(dut)
    await start(dut)
    addr = words - 1
    value = (1 << width) - 1

    dut.wr_en.value = 1
    dut.wr_addr.value = addr
    dut.wr_data.value = value
    await RisingEdge(dut.clk)
    dut.wr_en.value = 0
    dut.rd_en.value = 1
    dut.rd_addr.value = addr
    await RisingEdge(dut.clk)

    # later writes to the same word do not reach the held data
    dut.rd_en.value = 0
    dut.wr_en.value = 1
    dut.wr_data.value = 0
    await RisingEdge(dut.clk)
    dut.wr_en.value = 0
    for _ in range(5):
        await FallingEdge(dut.clk)
        assert int(dut.rd_data.value) == value


def run(name, sources, words, width, defines=None):
    kl_sim.run_cocotb(
        toplevel="kl_ram_1r1w",
        sources=sources,
        test_module="test_kl_ram_1r1w",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=11,
        parameters={"Words": words, "Width": width},
        defines=defines,
    )


@pytest.mark.unit
@pytest.mark.parametrize("words,width", [(24, 48), (200, 50)])
def test_kl_ram_1r1w_flop(words, width):
    run(f"flop_{words}x{width}", SOURCES, words, width)


@pytest.mark.unit
@pytest.mark.parametrize("words,width", [(200, 50), (64, 100), (96, 46), (24, 48)])
def test_kl_ram_1r1w_macro(words, width):
    run(f"macro_{words}x{width}", MACRO_SOURCES, words, width, {"KL_ASAP7_MACROS": None})
