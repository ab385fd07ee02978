# Symbol-cost contexts on the decoder core, beside bit-LLR ones, bit for bit against the model
import random

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge

import kl_sim
from klmodel import channel, code as codes_lib, decoder, encoder, qam
from test_kl_decoder import (
    BUILD, CLK_NS, HERE, JOBS, LANES, ST_DECODE_FAIL, ST_OK, DecoderEnv, Job, check_results, codeword_llrs,
    noise_llrs, pack, pack_array, run, seed,
)

COST_MAX = 255
COST_WR_FIELDS = [("ctx", 2), ("col", 5), ("word", 2), ("lane", 4), ("cost", 64 * 8)]
CTX_START_FIELDS = [("valid", 1), ("ctx", 2), ("costs", 1)]
CNP_OFFSET = 3


class CostJob(Job):
    """A decode job whose context is loaded with symbol costs, VN by VN, repeats included."""

    def __init__(self, code_index, code, writes, iter_limit, offset):
        super().__init__(code_index, code, np.zeros((code.n, 6)), iter_limit, offset)
        self.writes = writes
        self.costs = np.zeros((code.n, 64), dtype=np.int64)
        for vn, cost in writes:
            self.costs[vn] = np.minimum(self.costs[vn] + cost, COST_MAX)


def model_results(jobs):
    for job in jobs:
        if isinstance(job, CostJob):
            result = decoder.decode_costs(job.code, job.costs[None], job.iter_limit, job.offset)
        else:
            result = decoder.decode(job.code, job.llr[None], job.iter_limit, job.offset)
        decisions, iterations, weight = result
        job.expected = {
            "info": decisions[0][: job.code.info_symbols].tolist(),
            "iters": int(iterations[0]),
            "weight": int(weight[0]),
            "status": ST_OK if weight[0] == 0 else ST_DECODE_FAIL,
        }


# frames
def qam_costs(code, ebn0_db, rng, word=None):
    """Demapper costs of a codeword, by default a random one, over 64-QAM AWGN. The label
    of a point is the codeword symbol."""
    if word is None:
        word = encoder.encode(code, rng.integers(0, 64, size=code.info_symbols))
    es_n0 = qam.es_n0_from_ebn0(ebn0_db, channel.rate(code))
    return word, qam.symbol_costs(qam.awgn(qam.modulate(word), es_n0, rng), es_n0).astype(np.int64)


def load_plan(code, costs, rng, skip=0.05, repeat=0.3, extra=None):
    """Writes of one load: every sent VN in order, some left out, then a share of them
    again as a repetition would send them. Punctured and shortened VNs are never sent.
    extra gives the repeated VNs' costs, by default the first costs once more."""
    unsent = code.punctured_mask() | code.shortened_mask()
    sent = [vn for vn in range(code.n) if not unsent[vn] and rng.random() >= skip]
    writes = [(vn, costs[vn]) for vn in sent]
    again = sorted(rng.choice(sent, size=int(len(sent) * repeat)).tolist())
    for vn in again:
        writes.append((vn, costs[vn] if extra is None else extra[vn]))
    return writes


def cost_job(index, code, ebn0, iter_limit, rng, **plan):
    word, costs = qam_costs(code, ebn0, rng)
    _, second = qam_costs(code, ebn0, rng, word)
    writes = load_plan(code, costs, rng, extra=second, **plan)
    return CostJob(index, code, writes, iter_limit, code.job_offset(CNP_OFFSET))


def bit_job(index, code, ebn0, iter_limit, rng):
    return Job(index, code, codeword_llrs(code, 1, ebn0, rng)[0], iter_limit, code.job_offset(CNP_OFFSET))


class CostEnv(DecoderEnv):
    """The decoder environment with the cost port, and a start pulse before every load."""

    def __init__(self, dut, rng):
        super().__init__(dut, rng)
        self.cost_stall = 0.2
        self.load_beside = []

    async def start(self, codes):
        dut = self.dut
        assert len(dut.cost_wr) == sum(bits for _, bits in COST_WR_FIELDS)
        assert len(dut.ctx_start) == sum(bits for _, bits in CTX_START_FIELDS)
        await super().start(codes)

    async def load(self, job):
        dut = self.dut
        costs = isinstance(job, CostJob)
        self.load_beside.append(len(self.running))
        await FallingEdge(dut.clk)
        dut.ctx_start.value = pack(CTX_START_FIELDS, {"valid": 1, "ctx": job.ctx, "costs": int(costs)})
        await FallingEdge(dut.clk)
        dut.ctx_start.value = 0
        if not costs:
            self.pending_writes += self.context_words(job.ctx, job.code, job.llr)
            while self.pending_writes:
                await FallingEdge(dut.clk)
            return

        # one VN a transfer, taken at the next rising edge when ready is high now
        for vn, cost in job.writes:
            while self.rng.random() < self.cost_stall:
                dut.cost_wr_valid.value = 0
                dut.cost_wr.value = self.rng.getrandbits(len(dut.cost_wr))
                await FallingEdge(dut.clk)
            col, position = divmod(vn, job.code.z)
            word, lane = divmod(position, LANES)
            dut.cost_wr.value = pack(
                COST_WR_FIELDS,
                {"ctx": job.ctx, "col": col, "word": word, "lane": lane, "cost": pack_array(cost, 8)},
            )
            dut.cost_wr_valid.value = 1
            while not int(dut.cost_wr_ready.value):
                await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
        dut.cost_wr_valid.value = 0
        while not int(dut.cost_wr_idle.value):
            await FallingEdge(dut.clk)

    async def run_jobs(self, jobs, budget):
        """Load each job into a free context and submit it, while the others decode."""
        queue = list(jobs)
        start = self.cycle
        while queue or self.active:
            if queue and self.free_ctx:
                job_id = next((n for n in range(JOBS) if n not in self.active), None)
                if job_id is not None:
                    job = queue.pop(0)
                    self.active[job_id] = job
                    job.job_id = job_id
                    job.ctx = self.free_ctx.pop(0)
                    job.out_addr = 0x1000 * (len(self.finished) + len(queue) + 1)
                    await self.load(job)
                    self.submit_queue.append(job)
            await FallingEdge(self.dut.clk)
            assert self.cycle - start < budget, f"jobs not done after {budget} cycles"
            assert not self.errors, self.errors[0]
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        assert not self.errors, self.errors[0]


async def setup(dut, names):
    rng = random.Random(seed())
    codes = {index: codes_lib.load(name) for index, name in enumerate(names)}
    env = CostEnv(dut, rng)
    await env.start(codes)
    return env, codes


def log_jobs(jobs, log):
    for job in jobs:
        kind = "costs" if isinstance(job, CostJob) else "llr"
        log.info("%s %s: %d iterations, weight %d", job.code.name, kind, job.expected["iters"],
                 job.expected["weight"])


# tests
@cocotb.test(timeout_time=120_000 * CLK_NS, timeout_unit="ns")
async def cost_load_corners(dut):
    """Repeats that saturate at 255, VNs written three times in a row, VNs never written
    in a context that held another frame before, and noise-free costs."""
    env, codes = await setup(dut, ["n192_r12", "n384_r13"])
    nrng = np.random.default_rng(seed() + 20)
    code = codes[0]
    jobs = []

    # noise-free costs of a codeword decode in one iteration
    word, _ = qam_costs(code, 20.0, nrng)
    clean = qam.noiseless_costs(word).astype(np.int64)
    jobs.append(CostJob(0, code, load_plan(code, clean, nrng, skip=0, repeat=0), 8, 6))

    # every VN twice and some three times in a row, all labels but the best at 200
    _, costs = qam_costs(code, 8.0, nrng)
    heavy = np.where(costs > 0, 200, 0)
    writes = []
    for vn in range(code.n):
        count = 3 if vn % 5 == 0 else 2
        writes += [(vn, heavy[vn] if repeat else costs[vn]) for repeat in range(count)]
    jobs.append(CostJob(0, code, writes, 8, 6))

    # a third of the VNs never written, into contexts that each held a frame already
    for index in (0, 1, 0):
        jobs.append(cost_job(index, codes[index], 8.0, 10, nrng, skip=0.2, repeat=0.2))
    # punctured n384_r13 and the noisy costs of a frame that fails
    jobs.append(cost_job(1, codes[1], 7.0, 6, nrng))
    noise = nrng.integers(0, 256, size=(code.n, 64))
    jobs.append(CostJob(0, code, load_plan(code, noise, nrng), 3, 9))

    model_results(jobs)
    log_jobs(jobs, dut._log)
    assert jobs[0].expected["iters"] == 1 and jobs[0].expected["status"] == ST_OK
    assert (jobs[1].costs == COST_MAX).any(), "no label saturated"
    assert jobs[-1].expected["status"] == ST_DECODE_FAIL
    env.cost_stall = 0.3
    await env.run_jobs(jobs, 100_000)
    check_results(jobs, dut._log)


@cocotb.test(timeout_time=150_000 * CLK_NS, timeout_unit="ns")
async def cost_code_kinds(dut):
    """Cost frames of an EMS, a weight-3 and a T-EMS code, two in flight at a time."""
    env, codes = await setup(dut, ["n192_r12", "w3_n192_r12", "t_n192_r12"])
    nrng = np.random.default_rng(seed() + 21)
    jobs = []
    for ebn0 in (7.0, 8.5):
        for index, code in codes.items():
            jobs.append(cost_job(index, code, ebn0, 10, nrng))
    model_results(jobs)
    log_jobs(jobs, dut._log)
    await env.run_jobs(jobs, 140_000)
    check_results(jobs, dut._log)
    assert env.most_running >= 2, "the two decoder slots never held frames at the same time"


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def bits_and_costs_interleaved(dut):
    """Bit-LLR and cost frames in turn, so that the two slots decode different kinds side by
    side and the third context loads while both decode."""
    env, codes = await setup(dut, ["n192_r12", "t_n192_r12", "w3_n192_r12"])
    nrng = np.random.default_rng(seed() + 22)
    jobs = []
    for turn in range(4):
        index = turn % 3
        jobs.append(cost_job(index, codes[index], 7.5, 8, nrng))
        jobs.append(bit_job((index + 1) % 3, codes[(index + 1) % 3], 2.5, 8, nrng))
    jobs.append(Job(0, codes[0], noise_llrs(codes[0], 1, nrng)[0], 4, 6))
    jobs.append(cost_job(1, codes[1], 7.5, 8, nrng))
    model_results(jobs)
    log_jobs(jobs, dut._log)
    await env.run_jobs(jobs, 190_000)
    check_results(jobs, dut._log)
    beside = sum(count >= 2 for count in env.load_beside)
    dut._log.info("%d of %d loads started while both slots decoded", beside, len(jobs))
    assert beside >= 3, "too few loads overlapped both decoder slots"


@cocotb.test(timeout_time=600_000 * CLK_NS, timeout_unit="ns")
async def cost_sweep(dut):
    """Cost frames of four codes, punctured and shortened ones among them, over a range of
    Eb/N0, with bit-LLR frames between them."""
    env, codes = await setup(dut, ["n192_r12", "n384_r13", "t_n384_r56_ps", "w3_n192_r12"])
    nrng = np.random.default_rng(seed() + 23)
    jobs = []
    for ebn0 in (6.5, 7.5, 9.0):
        for index, code in codes.items():
            jobs.append(cost_job(index, code, ebn0 + (3.0 if index == 2 else 0.0), 12, nrng))
        jobs.append(bit_job(1, codes[1], 1.0 + ebn0 / 4, 8, nrng))
    model_results(jobs)
    log_jobs(jobs, dut._log)
    env.cost_stall = 0.0
    await env.run_jobs(jobs, 580_000)
    check_results(jobs, dut._log)


# builds
SHORT_TESTS = ["cost_load_corners", "cost_code_kinds", "bits_and_costs_interleaved"]


@pytest.mark.unit
@pytest.mark.compiled
def test_kl_decoder_costs():
    run("costs", module="test_kl_decoder_costs", testcase=SHORT_TESTS)


# The contexts are macros in the ASAP7 build, whose models give read data for one cycle only
@pytest.mark.unit
@pytest.mark.slow
def test_kl_decoder_costs_macros():
    kl_sim.run_cocotb(
        toplevel="kl_decoder",
        sources=["rtl/kl_decoder.f", "rtl/ram_models.f"],
        test_module="test_kl_decoder_costs",
        test_dir=HERE,
        build_dir=BUILD / "costs_macros",
        seed=7,
        defines={"KL_ASAP7_MACROS": None},
        testcase=SHORT_TESTS,
        timeout_s=3000,
    )


@pytest.mark.unit
@pytest.mark.slow
def test_kl_decoder_costs_sweep():
    run("costs_sweep", module="test_kl_decoder_costs", testcase=["cost_sweep"])
