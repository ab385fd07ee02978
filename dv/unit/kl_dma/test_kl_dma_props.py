# The AXI4 manager's proof properties as SVA, bound into both halves under the unit's traffic
import os
from pathlib import Path

import pytest

import kl_sim

# cocotb collects the imported tests, which then run again with the checks bound in
from test_kl_dma import (  # noqa: F401
    abort_read,
    far_addresses,
    random_traffic,
    read_errors,
    reset_mid_traffic,
    write_errors,
)

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_dma_props"
SOURCES = ["rtl/kl_dma.f", "formal/kl_dma_rd_props.sv", "formal/kl_dma_wr_props.sv"]


@pytest.mark.unit
def test_kl_dma_props():
    kl_sim.run_cocotb(
        toplevel="kl_dma",
        sources=SOURCES,
        test_module="test_kl_dma_props",
        test_dir=HERE,
        build_dir=BUILD,
        seed=13,
        timeout_s=1800,
    )
    # an SVA message does not always end the simulator with an error code
    log = BUILD / kl_sim._sim_name(None) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines() if line.lstrip().startswith("ERROR")]
    assert not errors, "\n".join(errors[:10])
