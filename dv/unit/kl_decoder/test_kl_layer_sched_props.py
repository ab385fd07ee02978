# The pass scheduler's proof properties as SVA, bound into kl_layer_sched under the decoder's traffic
import os
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

import kl_sim
from test_kl_decoder import CLK_NS, ST_ABORTED, Job, check_results, codeword_llrs, model_results, noise_llrs, seed, setup
from test_kl_decoder_abort import abort_on_target

# cocotb collects the imported tests, which then run again with the checks bound in
from test_kl_decoder_abort import abort_on_pass_issue  # noqa: F401
from test_kl_decoder_w3 import mixed_lone_frames, w2_w3_interleave, w3_abort_mid_decode  # noqa: F401

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build" / "dv")) / "kl_layer_sched_props"
SOURCES = ["rtl/kl_decoder.f", "formal/kl_layer_sched_props.sv"]

MSG_LEN = 16
SLOT_RUN = 2
IMPORTED_TESTS = ["abort_on_pass_issue", "mixed_lone_frames", "w2_w3_interleave", "w3_abort_mid_decode"]


class OfferWatch:
    """Times an abort so that it lands in the cycle in which the scheduler registers the
    offer of the victim's next pass, and counts the passes that issue from a slot that
    is no longer decoding."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.sched = dut.u_layer.u_sched
        self.target = None
        self.late_issues = 0
        cocotb.start_soon(self.watch())

    async def watch(self):
        sched = self.sched
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(sched.issue.value):
                slot = int(sched.issue_pass.value) >> (len(sched.issue_pass) - 1)
                state = int(sched.state_q.value) >> (3 * slot) & 7
                if state != SLOT_RUN:
                    self.late_issues += 1

            # The abort is driven at the next falling edge, two cycles before the boundary.
            if self.target is not None and self.env.abort_job is None:
                job, not_before = self.target
                boundary = int(sched.phase_q.value) == MSG_LEN - 2 and int(sched.port_q.value) <= 2
                if self.env.cycle >= not_before and boundary and int(sched.ready.value):
                    self.env.abort_job = job.job_id
                    self.target = None


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def abort_on_offer(dut):
    """Aborts that arrive one cycle before the boundary on which a pass of the victim
    issues, each victim followed by a frame on the same slot."""
    env, codes = await setup(dut, ["n192_r12", "w3_n192_r12"])
    watch = OfferWatch(dut, env)
    nrng = np.random.default_rng(seed() + 31)
    victims = []
    followers = []
    for index, not_before in ((0, 100), (1, 200), (0, 450), (1, 900)):
        code = codes[index]
        victim = Job(index, code, noise_llrs(code, 1, nrng)[0], 30, 6)
        follower = Job(index, code, codeword_llrs(code, 1, 2.0, nrng)[0], 4, 6)
        model_results([victim, follower])
        await abort_on_target(dut, env, watch, victim, follower, not_before)
        victims.append(victim)
        followers.append(follower)
    for victim in victims:
        assert victim.result["req"]["status"] == ST_ABORTED, f"aborted job answered {victim.result['req']}"
    check_results(followers, dut._log)
    assert watch.late_issues == 0, f"{watch.late_issues} passes issued from a slot that had stopped decoding"


def run(name, testcase):
    kl_sim.run_cocotb(
        toplevel="kl_decoder",
        sources=SOURCES,
        test_module="test_kl_layer_sched_props",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=7,
        testcase=testcase,
        timeout_s=3000,
    )
    # an SVA message does not always end the simulator with an error code
    log = BUILD / name / kl_sim._sim_name(None) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines()
              if line.lstrip().startswith(("ERROR", "%Error"))]
    assert not errors, "\n".join(errors[:10])


@pytest.mark.unit
@pytest.mark.slow
def test_kl_layer_sched_props():
    run("default", IMPORTED_TESTS)


@pytest.mark.unit
def test_kl_layer_sched_props_abort_on_offer():
    run("abort_on_offer", ["abort_on_offer"])
