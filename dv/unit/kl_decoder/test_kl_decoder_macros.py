# kl_decoder testbench again, with the ASAP7 macro models in place of the flop arrays
import os
from pathlib import Path

import pytest

import kl_sim

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build" / "dv")) / "kl_decoder"

# every code with both slots busy, the iteration limit, clean frames and an abort, in about
# a third of the time of the whole testbench
TESTCASES = ["noise_sweep", "iteration_limit", "noise_free", "abort_mid_decode"]


# In make test-slow since the T-EMS engines doubled its time. The top-level runs with
# KL_ASAP7_MACROS in make test keep the macro models under CI.
@pytest.mark.slow
@pytest.mark.unit
def test_kl_decoder_macros():
    kl_sim.run_cocotb(
        toplevel="kl_decoder",
        sources=["rtl/kl_decoder.f", "rtl/ram_models.f"],
        test_module="test_kl_decoder",
        test_dir=HERE,
        build_dir=BUILD / "macros",
        seed=7,
        defines={"KL_ASAP7_MACROS": None},
        testcase=TESTCASES,
        timeout_s=3000,
    )
