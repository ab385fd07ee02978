# The histogram unit's proof properties and invariants as SVA, bound into kl_hist under the unit's traffic
import os
from pathlib import Path

import pytest

import kl_sim

# cocotb collects the imported tests, which then run again with the checks bound in
from test_kl_hist import (  # noqa: F401
    clear_races,
    filters,
    queue_full,
    random_traffic,
    reset_pass,
    same_word,
    saturation,
)
from test_kl_hist import DEFAULT_TESTS, SMALL, SMALL_TESTS

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_hist_props"
SOURCES = ["rtl/kl_hist.f", "dv/unit/kl_hist/tb_kl_hist.sv", "formal/kl_hist_props.sv", "formal/kl_hist_lemmas.sv"]


def run(name, testcase, parameters=None):
    kl_sim.run_cocotb(
        toplevel="tb_kl_hist",
        sources=SOURCES,
        test_module="test_kl_hist_props",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=59,
        testcase=testcase,
        parameters=parameters,
        random_module="tb_kl_hist",
    )
    # an SVA message does not always end the simulator with an error code
    log = BUILD / name / kl_sim._sim_name(None) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines()
              if line.lstrip().startswith(("ERROR", "%Error"))]
    assert not errors, "\n".join(errors[:10])


@pytest.mark.unit
def test_kl_hist_props():
    run("default", DEFAULT_TESTS)


@pytest.mark.unit
def test_kl_hist_props_small():
    run("small", SMALL_TESTS, SMALL)
