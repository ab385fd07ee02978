# T-EMS codes on the decoder core, alone and beside EMS frames, bit for bit against the model
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest

import kl_sim
from klmodel import code as codes_lib
from klmodel import decoder
from test_kl_decoder import (
    BUILD, CLK_NS, SOURCES, DecoderEnv, Job, check_results, codeword_llrs, model_results, noise_llrs, run, seed,
    setup,
)

HERE = Path(__file__).resolve().parent

# the CNP_OFFSET of the jobs whose code has no offset of its own
CNP_OFFSET = 3

TEMS_CODES = ["t_n384_r56_w3", "t_n384_rw22"]


def job_of(index, code, llr, iter_limit, cnp_offset=CNP_OFFSET):
    """A job with the offset that the job queue gives it at descriptor read."""
    return Job(index, code, llr, iter_limit, code.job_offset(cnp_offset))


def with_offset(code, offset):
    """The same code with another offset of its own."""
    data = code.to_dict()
    data["offset"] = offset
    data["name"] = f"{code.name}_offset{offset}"
    return codes_lib.Code.from_dict(data)


def frames(index, code, levels, iter_limit, rng):
    """One codeword frame at each Eb/N0 and a noise frame that runs to the limit."""
    jobs = [job_of(index, code, codeword_llrs(code, 1, ebn0, rng)[0], iter_limit) for ebn0 in levels]
    jobs.append(job_of(index, code, noise_llrs(code, 1, rng)[0], 2))
    return jobs


def log_outcomes(jobs, log):
    for job in jobs:
        log.info("%s offset %d: status %d after %d iterations, syndrome weight %d", job.code.name, job.offset,
                 job.expected["status"], job.expected["iters"], job.expected["weight"])


def differing_pair(code_a, code_b, iter_limit, rng, tries=20):
    """LLRs on which the two codes, equal but for their offsets, decode differently in the model."""
    for _ in range(tries):
        llr = codeword_llrs(code_a, 1, 1.0, rng)
        a = decoder.decode(code_a, llr, iter_limit, code_a.job_offset(CNP_OFFSET))
        b = decoder.decode(code_b, llr, iter_limit, code_b.job_offset(CNP_OFFSET))
        if not np.array_equal(a[0], b[0]) or a[1][0] != b[1][0]:
            return llr[0]
    raise AssertionError(f"{code_a.name} and {code_b.name} decode alike on {tries} frames")


# tests
@cocotb.test(timeout_time=150_000 * CLK_NS, timeout_unit="ns")
async def tems_lone_frames(dut):
    """One frame at a time on each T-EMS code, so every layer waits for the last write of the one before."""
    env, codes = await setup(dut, TEMS_CODES)
    rng = np.random.default_rng(seed() + 41)
    jobs = [job_of(0, codes[0], codeword_llrs(codes[0], 1, 3.75, rng)[0], 6)] + frames(1, codes[1], (4.0,), 6, rng)
    model_results(jobs)
    log_outcomes(jobs, dut._log)
    for job in jobs:
        await env.run_jobs([job], 60_000)
    check_results(jobs, dut._log)


async def kinds_in_turn(dut, pairs, noise, budget):
    """Frames of a T-EMS and an EMS code in turn, so the two decoder slots hold one of each kind.
    pairs gives the code indices in submission order, noise adds a frame of each code that
    runs to its limit."""
    env, codes = await setup(dut, ["t_n384_r56_w3", "n192_r12", "t_n384_rw22", "w3_n192_r12"])
    rng = np.random.default_rng(seed() + 42)
    jobs = []
    for first, second in pairs:
        for index in (first, second):
            code = codes[index]
            jobs.append(job_of(index, code, codeword_llrs(code, 1, 3.75, rng)[0], 5))
    if noise:
        jobs += [job_of(index, code, noise_llrs(code, 1, rng)[0], 3) for index, code in codes.items()]
    model_results(jobs)
    log_outcomes(jobs, dut._log)
    env.data_ready_rate = 0.7
    await env.run_jobs(jobs, budget)
    check_results(jobs, dut._log)
    assert env.most_running >= 2, "the two decoder slots never held frames at the same time"


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def tems_beside_ems(dut):
    """A T-EMS frame beside an EMS frame, T-EMS first, then EMS first with the heaviest rows."""
    await kinds_in_turn(dut, ((0, 1), (3, 2)), False, 90_000)


@cocotb.test(timeout_time=300_000 * CLK_NS, timeout_unit="ns")
async def tems_beside_ems_long(dut):
    """Every pairing of the two kinds in both orders, then a frame of each code that runs to its limit."""
    await kinds_in_turn(dut, ((0, 1), (3, 2), (1, 0), (2, 3), (0, 3), (1, 2)), True, 280_000)


@cocotb.test(timeout_time=120_000 * CLK_NS, timeout_unit="ns")
async def offsets_interleaved(dut):
    """Two frames of one matrix with different offsets in the two decoder slots at once, for
    T-EMS and for EMS, on LLRs where the offsets change the model's outcome."""
    tems = codes_lib.load("t_n192_r12")
    ems = codes_lib.load("n192_r12")
    codes = {0: with_offset(tems, 1), 1: with_offset(tems, 9), 2: with_offset(ems, 0), 3: with_offset(ems, 12)}
    env = DecoderEnv(dut, random.Random(seed()))
    await env.start(codes)
    rng = np.random.default_rng(seed() + 43)
    jobs = []
    for first, second in ((0, 1), (2, 3)):
        llr = differing_pair(codes[first], codes[second], 4, rng)
        jobs += [job_of(first, codes[first], llr, 4), job_of(second, codes[second], llr, 4)]
    model_results(jobs)
    log_outcomes(jobs, dut._log)
    await env.run_jobs(jobs, 100_000)
    check_results(jobs, dut._log)
    assert env.most_running >= 2, "the two decoder slots never held frames at the same time"


@cocotb.test(timeout_time=600_000 * CLK_NS, timeout_unit="ns")
async def tems_noise_sweep(dut):
    """Frames of every T-EMS test code over a range of noise levels, two in flight at a time."""
    names = [name for name in codes_lib.names() if codes_lib.expected_reason(name) == codes_lib.ACCEPTED
             and codes_lib.load(name).kind == codes_lib.TEMS]
    env, codes = await setup(dut, names)
    rng = np.random.default_rng(seed() + 44)
    jobs = []
    for index, code in codes.items():
        for ebn0 in (3.0, 3.5, 4.0, 4.5):
            jobs.append(job_of(index, code, codeword_llrs(code, 1, ebn0, rng)[0], 8))
    model_results(jobs)
    log_outcomes(jobs, dut._log)
    await env.run_jobs(jobs, 580_000)
    check_results(jobs, dut._log)
    dut._log.info("iterations seen: %s", sorted({job.expected["iters"] for job in jobs}))


# builds
SHORT_TESTS = ["tems_lone_frames", "tems_beside_ems", "offsets_interleaved"]
LONG_TESTS = ["tems_noise_sweep", "tems_beside_ems_long"]


def run_with_props(name, testcase):
    """The tests again with the scheduler's message-hazard properties bound into kl_layer_sched."""
    kl_sim.run_cocotb(
        toplevel="kl_decoder",
        sources=SOURCES + ["formal/kl_layer_sched_props.sv"],
        test_module="test_kl_decoder_tems",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=7,
        testcase=testcase,
        timeout_s=3000,
    )


@pytest.mark.unit
@pytest.mark.slow
def test_kl_decoder_tems():
    run("tems", module="test_kl_decoder_tems", testcase=SHORT_TESTS)


@pytest.mark.unit
def test_kl_decoder_tems_props():
    run_with_props("tems_props", ["tems_beside_ems"])


@pytest.mark.unit
@pytest.mark.slow
def test_kl_decoder_tems_long():
    run_with_props("tems_long", LONG_TESTS)
