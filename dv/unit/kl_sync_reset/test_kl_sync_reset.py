# Testbench of kl_sync_reset
import os
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import kl_sim

CLK_NS = 10

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_sync_reset"


@cocotb.test(timeout_time=100 * CLK_NS, timeout_unit="ns")
async def assert_and_release(dut):
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start(start_high=False))
    dut.rst_n_in.value = 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.rst_n_out.value) == 0

    # release counts two edges
    await FallingEdge(dut.clk)
    dut.rst_n_in.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.rst_n_out.value) == 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.rst_n_out.value) == 1

    # assertion does not wait for the clock
    await Timer(CLK_NS // 5, unit="ns")
    dut.rst_n_in.value = 0
    await Timer(1, unit="ns")
    assert int(dut.rst_n_out.value) == 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.rst_n_out.value) == 0


@pytest.mark.unit
def test_kl_sync_reset():
    kl_sim.run_cocotb(
        toplevel="kl_sync_reset",
        sources=["rtl/kl_pkg.sv", "rtl/kl_sync_reset.sv"],
        test_module="test_kl_sync_reset",
        test_dir=HERE,
        build_dir=BUILD / "default",
        seed=5,
    )
