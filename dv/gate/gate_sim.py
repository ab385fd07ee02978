"""Gate-level runs of the synthesized top (make gate-sim), kept out of make test by the file name."""

import os
from pathlib import Path

import pytest

import kl_sim

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BUILD = REPO / os.environ.get("KL_BUILD_DIR", "build")
TOP = "klatovy_ldpc"
TOP_FILES = "rtl/klatovy_ldpc.f"
NETLIST = BUILD / "synth" / TOP / f"{TOP}.v"
WRAPPER = "tb_gate_top"

# ASAP7 cell models from the platform, RVT only, with empty modules for the physical cells
CELL_MODELS = Path(os.path.expandvars("$FLOW_HOME/platforms/asap7/verilog/stdcell"))

REWRITE = {"COCOTB_REWRITE_ASSERTION_FILES": "gate_tests.py top_tests.py env.py sequences.py axi_checker.py"}

# One simulation per code, each in its own folder, so that pytest -n can run them side by side
CODES = os.environ.get("KL_GATE_CODES", "").split()


def netlist_sources():
    """The netlist with its cell and macro models, refused when it is missing or older than its RTL."""
    if not NETLIST.is_file():
        raise AssertionError(f"no netlist at {NETLIST}, run make synth")
    rtl, _, _ = kl_sim.expand_sources([TOP_FILES])
    built = NETLIST.stat().st_mtime
    newer = [path for path in rtl + [REPO / TOP_FILES] if path.stat().st_mtime > built]
    if newer:
        raise AssertionError(f"netlist {NETLIST} is older than {newer[0]}, run make synth")

    if "$" in str(CELL_MODELS) or not CELL_MODELS.is_dir():
        raise AssertionError(f"cell models not found at {CELL_MODELS} (FLOW_HOME)")
    cells = sorted(CELL_MODELS.glob("asap7sc7p5t_*_RVT_*.v"))
    if len(cells) != 5:
        raise AssertionError(f"expected the 5 RVT cell model files in {CELL_MODELS}, found {len(cells)}")
    return ["rtl/kl_pkg.sv", "rtl/ram_models.f"] + cells + [CELL_MODELS / "empty.v", NETLIST, HERE / f"{WRAPPER}.sv"]


def test_gate_codes_given():
    assert CODES, "KL_GATE_CODES names no code"


@pytest.mark.parametrize("code", CODES)
def test_gate_decode(code):
    kl_sim.run_cocotb(
        WRAPPER, netlist_sources(), "gate_tests", HERE, BUILD / "gate" / "decode" / code, seed=1,
        testcase="GateDecodeTest", timeout_s=int(os.environ.get("KL_GATE_TIMEOUT_S", "14400")),
        extra_env={**REWRITE, "KL_GATE_CODES": code}, random_init=False, specify=False,
    )
