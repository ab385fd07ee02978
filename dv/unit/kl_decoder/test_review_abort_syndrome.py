# Aborts around the syndrome pass that ends a converging frame, with the next frame on the same decoder slot
import os
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import kl_sim
from test_kl_decoder import (
    CONTEXTS, ST_ABORTED, Job, check_results, codeword_llrs, model_results, noise_llrs, seed, setup,
)

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build" / "dv")) / "kl_decoder"
SOURCES = ["rtl/kl_decoder.f"]

FILLER_ITERS = 30


class Round:
    """A filler frame that holds one decoder slot, a victim in the other slot that
    converges, and a follower that can only take the victim's slot."""

    def __init__(self, env, code, victim_llr, follower_llr, filler_llr, victim_iters):
        self.env = env
        self.filler = Job(0, code, filler_llr, FILLER_ITERS, 6)
        self.victim = Job(0, code, victim_llr, victim_iters, 6)
        self.follower = Job(0, code, follower_llr, 10, 6)
        model_results([self.filler, self.victim, self.follower])
        self.victim_request = None
        self.follower_accepted = None
        self.abort_at = None

    async def load(self, job, job_id):
        env = self.env
        while not env.free_ctx:
            await FallingEdge(env.dut.clk)
        job.job_id = job_id
        job.ctx = env.free_ctx.pop(0)
        job.out_addr = 0x1000 * (job_id + 1)
        env.active[job_id] = job
        env.pending_writes += env.context_words(job.ctx, job.code, job.llr)
        while env.pending_writes:
            await FallingEdge(env.dut.clk)

    async def accepted(self, job, budget=5_000):
        env = self.env
        start = env.cycle
        while job.accepted_at is None:
            assert env.cycle - start < budget, f"job {job.job_id} not accepted"
            await FallingEdge(env.dut.clk)

    async def run(self, abort_delay, budget=60_000):
        """Abort the victim abort_delay cycles after its acceptance (None: no abort)."""
        env = self.env
        start = env.cycle

        # filler first, so it takes the lower decoder slot
        await self.load(self.filler, 1)
        env.submit_queue.append(self.filler)
        await self.accepted(self.filler)
        await self.load(self.victim, 2)
        env.submit_queue.append(self.victim)
        await self.accepted(self.victim)

        # the follower's context is written while the victim decodes, and it asks for a
        # decoder slot as soon as the victim has answered
        await self.load(self.follower, 3)
        while self.victim.result is None:
            if abort_delay is not None and self.abort_at is None and env.cycle >= self.victim.accepted_at + abort_delay:
                env.abort_job = self.victim.job_id
                self.abort_at = env.cycle
            assert env.cycle - start < budget, "victim not answered"
            await FallingEdge(env.dut.clk)
        self.victim_request = env.cycle
        env.submit_queue.append(self.follower)
        await self.accepted(self.follower)
        self.follower_accepted = env.cycle

        # then the filler goes
        await ClockCycles(env.dut.clk, 50)
        env.abort_job = self.filler.job_id
        while env.active:
            assert env.cycle - start < budget, f"jobs {sorted(env.active)} still active"
            await FallingEdge(env.dut.clk)
        await ClockCycles(env.dut.clk, 300)
        assert not env.errors, env.errors[0]
        assert sorted(env.free_ctx) == list(range(CONTEXTS)), f"contexts still held: {env.free_ctx}"

    def check(self, log):
        victim = self.victim
        req = victim.result["req"]
        if req["status"] == ST_ABORTED:
            assert req["write"] == 0 and victim.result["data"] is None, f"aborted victim answered {req}"
            outcome = "ABORTED"
        else:
            check_results([victim], log)
            outcome = "decoded"
        check_results([self.follower], log)
        filler = self.filler.result["req"]
        assert filler["status"] == ST_ABORTED and filler["write"] == 0, f"filler answered {filler}"
        return outcome


def frames(code, nrng, iterations, count):
    """Frames that the model decodes in exactly the given number of iterations."""
    found = []
    for ebn0 in np.linspace(6.0, 1.5, 19):
        for llr in codeword_llrs(code, 6, ebn0, nrng):
            job = Job(0, code, llr, 10, 6)
            model_results([job])
            if job.expected["status"] == 0 and job.expected["iters"] == iterations:
                found.append(llr)
                if len(found) == count:
                    return found
    raise AssertionError(f"no frames that converge in {iterations} iterations")


async def sweep(dut, iterations):
    env, codes = await setup(dut, ["n192_r12"])
    env.entry_ready_rate = 1.0
    code = codes[0]
    nrng = np.random.default_rng(seed() + 20 + iterations)
    victim_llr = frames(code, nrng, iterations, 1)[0]
    follower_llr = frames(code, nrng, 3, 1)[0]
    filler_llr = noise_llrs(code, 1, nrng)[0]

    # the victim's own answer time without an abort, from the same idle start
    first = Round(env, code, victim_llr, follower_llr, filler_llr, 10)
    await first.run(None)
    outcome = first.check(dut._log)
    assert outcome == "decoded"
    answer = first.victim_request - first.victim.accepted_at
    dut._log.info("victim converging in %d iterations answers %d cycles after acceptance", iterations, answer)

    # aborts from before the last syndrome pass to just after the answer
    seen = {}
    for delay in range(answer - 51, answer + 3, 3):
        trial = Round(env, code, victim_llr, follower_llr, filler_llr, 10)
        await trial.run(delay)
        outcome = trial.check(dut._log)
        seen.setdefault(outcome, []).append(delay - answer)
        if trial.abort_at is None:
            dut._log.info("abort %+d cycles from the answer: the victim answered first", delay - answer)
            continue
        dut._log.info("abort %+d cycles from the answer: victim %s, follower accepted %d cycles after the abort",
                      delay - answer, outcome, trial.follower_accepted - trial.abort_at)
    dut._log.info("outcomes by abort time relative to the answer: %s", seen)
    assert "ABORTED" in seen and "decoded" in seen, f"the sweep did not cross the frame end: {seen}"


@cocotb.test(timeout_time=3_000_000 * 10, timeout_unit="ns")
async def abort_first_syndrome(dut):
    """The victim converges in its first iteration."""
    await sweep(dut, 1)


@cocotb.test(timeout_time=3_000_000 * 10, timeout_unit="ns")
async def abort_later_syndrome(dut):
    """The victim converges in its third iteration."""
    await sweep(dut, 3)


def run(name, testcase, sim=None):
    kl_sim.run_cocotb(
        toplevel="kl_decoder",
        sources=SOURCES,
        test_module="test_review_abort_syndrome",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=7,
        sim=sim,
        testcase=testcase,
        timeout_s=3000,
    )


@pytest.mark.unit
@pytest.mark.compiled
def test_kl_decoder_abort_first_syndrome():
    run("abort_first_syndrome", "abort_first_syndrome")


# The first-syndrome case stays in make test; this one runs twice as long with the
# T-EMS engines in the model, so it went to make test-slow to keep CI's CPU time down.
@pytest.mark.slow
@pytest.mark.unit
def test_kl_decoder_abort_later_syndrome():
    run("abort_later_syndrome", "abort_later_syndrome")
