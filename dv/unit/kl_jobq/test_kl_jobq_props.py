# The job table's proof properties as SVA, bound into kl_jobq under the unit's traffic
import os
from pathlib import Path

import pytest

import kl_sim

# cocotb collects the imported tests, which then run again with the checks bound in
from test_kl_jobq import (  # noqa: F401
    abort_in_each_state,
    code_invalidate_at_arrival,
    completion_ring_full,
    cost_abort_in_each_state,
    cost_descriptor_checks,
    cost_job_ignores_slot,
    cost_traffic,
    descriptor_read_error,
    flush_racing_dispatch,
    flush_then_read_error,
    hist_events,
    hist_ready_holds_records,
    random_traffic,
    read_error_then_flush,
    reset_in_traffic,
    ring_priority,
    slot_invalidate_and_code_invalidate,
    slot_invalidate_at_dispatch,
    slot_serialization,
)

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_jobq_props"
SOURCES = ["rtl/kl_regs.f", "rtl/kl_jobq.f", "dv/unit/kl_jobq/tb_kl_jobq.sv", "formal/kl_jobq_props.sv"]


@pytest.mark.unit
def test_kl_jobq_props():
    kl_sim.run_cocotb(
        toplevel="tb_kl_jobq",
        sources=SOURCES,
        test_module="test_kl_jobq_props",
        test_dir=HERE,
        # Verilator starts its clock at a random level, and an edge at time 0 would let the
        # checks see registers before reset
        random_init=kl_sim._sim_name(None) != "verilator",
        build_dir=BUILD,
        seed=43,
        random_module="tb_kl_jobq",
        timeout_s=1200,
    )
    # an SVA message does not always end the simulator with an error code
    log = BUILD / kl_sim._sim_name(None) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines() if line.lstrip().startswith("ERROR")]
    assert not errors, "\n".join(errors[:10])
