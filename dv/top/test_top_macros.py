"""Top-level tests again with the ASAP7 macro models in place of the large flop arrays."""

import os
from pathlib import Path

import pytest

import kl_sim

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BUILD = REPO / os.environ.get("KL_BUILD_DIR", "build") / "top" / "macros"
SOURCES = ["rtl/klatovy_ldpc.f", "rtl/ram_models.f"]

# cocotb rewrites asserts in every imported module by default, which breaks galois's compiled code
REWRITE = {"COCOTB_REWRITE_ASSERTION_FILES": "top_tests.py env.py sequences.py axi_checker.py"}

pytestmark = pytest.mark.top


def run(testcase, seed=1, timeout_s=1200):
    return kl_sim.run_cocotb(
        "klatovy_ldpc", SOURCES, "top_tests", HERE, BUILD / testcase, seed=seed,
        defines={"KL_ASAP7_MACROS": None}, testcase=testcase, timeout_s=timeout_s, extra_env=REWRITE,
    )


def test_decode_sweep_macros():
    run("DecodeSweepTest")


def test_harq_same_slot_macros():
    run("HarqTest")


def test_reset_in_traffic_macros():
    run("ResetTest")
