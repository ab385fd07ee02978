# Aborts in the first two iterations, each followed by a frame on the same decoder slot
import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from test_kl_decoder import (
    CLK_NS, Job, check_aborted, check_results, codeword_llrs, model_results, noise_llrs, run, seed, setup,
)

MSG_LEN = 16
VICTIM_ITERS = 30

# cycles from the victim's acceptance to its abort, spread over its first two iterations
SPREAD_DELAYS = (40, 150, 260, 330, 420, 470, 560, 700, 860, 1000, 1150)


class IssueWatch:
    """Counts the cycles in which an abort and a pass issue meet, and can time an abort
    so that it lands on the next pass issue."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.sched = dut.u_layer.u_sched
        self.meetings = 0
        self.target = None
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.abort.value) >> 3 & 1 and int(self.sched.issue.value):
                self.meetings += 1

            # The abort is driven at the next falling edge, so we request it a cycle ahead
            # of the boundary on which the pass will issue.
            if self.target is not None and self.env.abort_job is None:
                job, not_before = self.target
                ready = int(self.sched.ready.value)
                boundary = int(self.sched.phase_q.value) == MSG_LEN - 1 and int(self.sched.port_q.value) <= 1
                if self.env.cycle >= not_before and boundary and ready:
                    self.env.abort_job = job.job_id
                    self.target = None


def victim_and_follower(index, code, nrng):
    victim = Job(index, code, noise_llrs(code, 1, nrng)[0], VICTIM_ITERS, 6)
    follower = Job(index, code, codeword_llrs(code, 1, 2.0, nrng)[0], 4, 6)
    model_results([victim, follower])
    assert victim.expected["status"] != 0, "the victim converged in the model"
    return victim, follower


async def abort_on_target(dut, env, watch, victim, follower, not_before):
    """Runs the victim with its abort timed by the watch, then the follower on the same slot."""
    runner = cocotb.start_soon(env.run_jobs([victim], 30_000))
    while victim.accepted_at is None:
        await FallingEdge(dut.clk)
    watch.target = (victim, victim.accepted_at + not_before)
    await runner
    await env.run_jobs([follower], 30_000)
    assert watch.target is None, f"no pass boundary found after cycle {not_before} of the victim"


# tests
@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def abort_early_then_next_frame(dut):
    """Aborts spread over the first two iterations, each victim followed by a frame that
    must match the model. Both take decoder slot 0, the lowest idle one."""
    env, codes = await setup(dut, ["n192_r12"])
    watch = IssueWatch(dut, env)
    nrng = np.random.default_rng(seed() + 11)
    code = codes[0]
    victims = []
    followers = []
    for delay in SPREAD_DELAYS:
        victim, follower = victim_and_follower(0, code, nrng)
        await env.run_jobs([victim], 20_000, abort_after=(victim, delay))
        await env.run_jobs([follower], 20_000)
        victims.append(victim)
        followers.append(follower)
        dut._log.info("abort %d cycles after acceptance, follower took %d cycles", delay,
                      follower.done_at - follower.accepted_at)
    check_aborted(env, victims)
    check_results(followers, dut._log)
    dut._log.info("aborts that met a pass issue: %d", watch.meetings)


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def abort_on_pass_issue(dut):
    """Aborts that arrive in the very cycle a pass of the victim issues, each victim
    followed by a frame on the same slot."""
    env, codes = await setup(dut, ["n192_r12", "n384_r56"])
    watch = IssueWatch(dut, env)
    nrng = np.random.default_rng(seed() + 12)
    victims = []
    followers = []
    for index, not_before in ((0, 100), (0, 450), (1, 200), (0, 900), (1, 1300)):
        victim, follower = victim_and_follower(index, codes[index], nrng)
        await abort_on_target(dut, env, watch, victim, follower, not_before)
        victims.append(victim)
        followers.append(follower)
    check_aborted(env, victims)
    check_results(followers, dut._log)
    dut._log.info("aborts that met a pass issue: %d of %d", watch.meetings, len(victims))
    assert watch.meetings == len(victims), f"only {watch.meetings} aborts met a pass issue"


# builds
@pytest.mark.unit
@pytest.mark.compiled
def test_kl_decoder_abort():
    run("abort", module="test_kl_decoder_abort")


@pytest.mark.unit
def test_kl_decoder_abort_verilator():
    run("abort_verilator", sim="verilator", module="test_kl_decoder_abort")
