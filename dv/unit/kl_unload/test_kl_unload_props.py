# The output writer's proof properties as SVA, bound in under the unit's traffic
import os
from pathlib import Path

import pytest

import kl_sim

# cocotb collects the imported tests, which then run again with the checks bound in
from test_kl_unload import full_rate, mixed, sizes  # noqa: F401

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_unload_props"
SOURCES = ["rtl/kl_unload.f", "formal/kl_unload_props.sv"]


@pytest.mark.unit
def test_kl_unload_props():
    kl_sim.run_cocotb(
        toplevel="kl_unload",
        sources=SOURCES,
        test_module="test_kl_unload_props",
        test_dir=HERE,
        build_dir=BUILD,
        seed=37,
    )
    # an SVA message does not always end the simulator with an error code
    log = BUILD / kl_sim._sim_name(None) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines() if line.lstrip().startswith("ERROR")]
    assert not errors, "\n".join(errors[:10])
