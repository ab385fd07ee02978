# The reservation logic's proof properties as SVA, bound into the scheduler under the unit's rows of both kinds
import os
from pathlib import Path

import pytest

import kl_sim

# cocotb collects the imported tests, which then run again with the checks bound in
from test_kl_cnp import (  # noqa: F401
    back_to_back,
    duplicates_and_short_lists,
    first_use_of_each_store,
    random_mix,
    sparse_rows,
    weight4_every_64,
    weight12_every_192,
    weight12_then_weight3,
    zero_costs,
)
from test_kl_cnp_tems import (  # noqa: F401
    kind_switch,
    mixed_kinds,
    reset_in_traffic,
)

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_cnp_props"
SOURCES = [
    "rtl/kl_cnp.f",
    "formal/kl_cnp_sched_props.sv",
    "formal/kl_cnp_sched_lemmas.sv",
    "formal/kl_cnp_sched_store.sv",
    "formal/kl_cnp_mix_props.sv",
]


@pytest.mark.unit
@pytest.mark.parametrize("lead", [pytest.param(32, marks=pytest.mark.slow), 33])
def test_kl_cnp_props(lead):
    kl_sim.run_cocotb(
        toplevel="kl_cnp",
        sources=SOURCES,
        test_module="test_kl_cnp_props",
        test_dir=HERE,
        # Verilator starts its clock at a random level, and an edge at time 0 would let the
        # checks see registers before reset
        random_init=kl_sim._sim_name(None) != "verilator",
        build_dir=BUILD / f"lead{lead}",
        seed=9,
        parameters={"Lead": lead},
        timeout_s=1800,
        extra_env={"KL_CNP_LEAD": lead},
    )
    # an SVA message does not always end the simulator with an error code
    log = BUILD / f"lead{lead}" / kl_sim._sim_name(None) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines() if line.lstrip().startswith("ERROR")]
    assert not errors, "\n".join(errors[:10])
