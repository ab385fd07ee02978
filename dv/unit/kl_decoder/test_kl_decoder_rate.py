# Cycles per frame of the decoder core at six iterations, for the weight-12 and the weight-6 code,
# and the figures of codes with column weight 3, of T-EMS codes and of a stream of both kinds
import json
import os
from pathlib import Path

import cocotb
import numpy as np
import pytest

from test_kl_decoder import BUILD, CLK_NS, Job, check_results, model_results, noise_llrs, run, seed, setup

FRAMES = 24
# a T-EMS frame takes about three times as long as a frame of n192_r12
TEMS_FRAMES = 16
ITERATIONS = 6
ROW_CYCLES = 16


async def measure(dut, env, codes, index, frames, rng):
    """Run noise frames, which never converge, back to back and return the steady-state
    cycles per frame over the completions of the middle half of the stream."""
    code = codes[index]
    name = code.name
    env.most_running = 0
    jobs = [Job(index, code, llr, ITERATIONS, 30) for llr in noise_llrs(code, frames, rng)]
    model_results(jobs)
    assert all(job.expected["iters"] == ITERATIONS for job in jobs)
    await env.run_jobs(jobs, 400_000)
    check_results(jobs, dut._log)
    assert env.most_running >= 2, "the two decoder slots never held frames at the same time"
    done = sorted(job.done_at for job in jobs)
    dut._log.info("%s completions at cycles %s", name, done)

    # the ends are left out because the decoder slots fill at the start and run dry at the end
    # the two slots finish in pairs, so the window spans an even number of gaps
    quarter = frames // 4
    steady = (done[3 * quarter] - done[quarter]) / (2 * quarter)

    # every row pass holds the CNP input for 16 cycles an edge, so no two frames can beat this
    floor = row_floor(code)
    dut._log.info("%s, %d iterations: %.0f cycles per frame, CNP input floor %d", name, ITERATIONS, steady, floor)
    assert steady >= floor, f"{steady:.0f} cycles per frame is below the CNP input floor of {floor}"
    return steady


def row_floor(code):
    """Cycles of CNP input that one frame of the code takes at six iterations."""
    row_cycles = sum(ROW_CYCLES * sum(1 for row, _, _, _ in code.entries if row == r) for r in range(code.mb))
    return row_cycles * (code.z // 16) * ITERATIONS


async def measure_codes(dut, names, seed_offset, out, frames=FRAMES):
    """Measures each code in turn and writes the figures as JSON to the file that the variable out names."""
    env, codes = await setup(dut, names)
    rng = np.random.default_rng(seed() + seed_offset)
    figures = {}
    for index, code in codes.items():
        figures[code.name] = await measure(dut, env, codes, index, frames, rng)
    Path(os.environ[out]).write_text(json.dumps(figures))
    return figures


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def cycles_per_frame(dut):
    """n384_r56 (Z = 16, row weight 12) and n192_r12 one after the other, each with two frames in flight."""
    figures = await measure_codes(dut, ["n384_r56", "n192_r12"], 11, "KL_RATE_OUT")
    assert figures["n192_r12"] <= 3600, f"n192_r12: {figures['n192_r12']:.0f} cycles per frame, the target is 3600"


@cocotb.test(timeout_time=600_000 * CLK_NS, timeout_unit="ns")
async def cycles_per_frame_w3(dut):
    """w3_n192_r12 (row weight 5) and the review's C-1 code (Z = 16, row weight 11), reported without a target."""
    await measure_codes(dut, ["w3_n192_r12", "w3_c1"], 12, "KL_RATE_OUT_W3")


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def cycles_per_frame_t_r56_w3(dut):
    """t_n384_r56_w3 (T-EMS, rows of 17), reported without a target."""
    await measure_codes(dut, ["t_n384_r56_w3"], 13, "KL_RATE_OUT_TEMS", TEMS_FRAMES)


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def cycles_per_frame_t_rw22(dut):
    """t_n384_rw22 (T-EMS, rows of 22, 22, 12 and 12), reported without a target."""
    await measure_codes(dut, ["t_n384_rw22"], 14, "KL_RATE_OUT_TEMS", TEMS_FRAMES)


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def cycles_per_frame_t_n192(dut):
    """t_n192_r12, the matrix of n192_r12 committed as a T-EMS code, reported without a target."""
    await measure_codes(dut, ["t_n192_r12"], 15, "KL_RATE_OUT_TEMS")


@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def cycles_per_frame_alternating(dut):
    """A stream that alternates n192_r12 (EMS) and t_n384_r56_w3 (T-EMS) frames, so the two
    decoder slots mostly hold one frame of each kind, reported without a target."""
    env, codes = await setup(dut, ["n192_r12", "t_n384_r56_w3"])
    rng = np.random.default_rng(seed() + 16)
    jobs = [Job(index, codes[index], noise_llrs(codes[index], 1, rng)[0], ITERATIONS, 30)
            for index in [0, 1] * (TEMS_FRAMES // 2)]
    model_results(jobs)
    assert all(job.expected["iters"] == ITERATIONS for job in jobs)
    await env.run_jobs(jobs, 400_000)
    check_results(jobs, dut._log)
    assert env.most_running >= 2, "the two decoder slots never held frames at the same time"
    done = sorted(job.done_at for job in jobs)
    dut._log.info("alternating stream completions at cycles %s", done)
    quarter = TEMS_FRAMES // 4
    steady = (done[3 * quarter] - done[quarter]) / (2 * quarter)
    floor = (row_floor(codes[0]) + row_floor(codes[1])) / 2
    dut._log.info("n192_r12 and t_n384_r56_w3 in turn, %d iterations: %.0f cycles per frame, CNP input floor %.0f",
                  ITERATIONS, steady, floor)
    assert steady >= floor, f"{steady:.0f} cycles per frame is below the CNP input floor of {floor:.0f}"
    name = "n192_r12 and t_n384_r56_w3 in turn"
    Path(os.environ["KL_RATE_OUT_TEMS"]).write_text(json.dumps({name: steady}))


@pytest.mark.unit
@pytest.mark.slow
def test_kl_decoder_rate():
    out = BUILD / "rate" / "rate.json"
    out_w3 = BUILD / "rate" / "rate_w3.json"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.unlink(missing_ok=True)
    out_w3.unlink(missing_ok=True)
    run(
        "rate",
        testcase=["cycles_per_frame", "cycles_per_frame_w3"],
        module="test_kl_decoder_rate",
        extra_env={"KL_RATE_OUT": str(out), "KL_RATE_OUT_W3": str(out_w3)},
    )
    figures = json.loads(out.read_text())
    figures.update(json.loads(out_w3.read_text()))
    for name, cycles in figures.items():
        print(f"{name}: {cycles:.0f} cycles per frame at {ITERATIONS} iterations")


@pytest.mark.unit
@pytest.mark.slow
@pytest.mark.parametrize("testcase", ["cycles_per_frame_t_r56_w3", "cycles_per_frame_t_rw22", "cycles_per_frame_t_n192",
                                      "cycles_per_frame_alternating"])
def test_kl_decoder_rate_tems(testcase):
    out = BUILD / testcase / "rate.json"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.unlink(missing_ok=True)
    run(testcase, testcase=testcase, module="test_kl_decoder_rate", extra_env={"KL_RATE_OUT_TEMS": str(out)})
    for name, cycles in json.loads(out.read_text()).items():
        print(f"{name}: {cycles:.0f} cycles per frame at {ITERATIONS} iterations")
