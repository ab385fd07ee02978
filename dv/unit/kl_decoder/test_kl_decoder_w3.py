# Codes with column weight 3 on the decoder core, bit for bit against the model
import re
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from test_kl_decoder import (
    CLK_NS, Job, abort_twice, check_results, clean_frames, codeword_llrs, convergence_over, lone_frames,
    model_results, noise_llrs, noise_then_codeword, run, seed, setup, sweep_jobs, two_codes_in_turn,
)

W3_CODES = ["w3_n192_r12", "w3_n384_r13", "w3_mixed_rw12", "w3_c1", "w3_z64"]


class LayerWatch:
    """Counts the layer's weight-3 events: passes that read two other halves, scoreboard
    waits on a half-C write, and passes held back by the syndrome guard."""

    def __init__(self, dut):
        self.dut = dut
        self.layer = dut.u_layer
        self.front_pairs = 0
        self.back_pairs = 0
        self.half_c_waits = 0
        self.guard_holds = 0
        cocotb.start_soon(self.watch())

    async def watch(self):
        front = self.layer.fe_msg_en2
        back = self.layer.be_msg_en2
        half_c = self.layer.u_sched.cover_wait_half_c
        guard = self.layer.u_sched.cover_syn_guard
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            self.front_pairs += int(front.value)
            self.back_pairs += int(back.value)
            self.half_c_waits += int(half_c.value)
            self.guard_holds += int(guard.value)

    def log(self, log):
        log.info("two-half reads: %d message path, %d decision path; half-C waits %d; syndrome guard holds %d",
                 self.front_pairs, self.back_pairs, self.half_c_waits, self.guard_holds)


# tests
@cocotb.test(timeout_time=400_000 * CLK_NS, timeout_unit="ns")
async def w3_noise_sweep(dut):
    """Frames of every weight-3 code over a range of noise levels, two in flight at a time."""
    env, codes = await setup(dut, W3_CODES)
    watch = LayerWatch(dut)
    jobs = sweep_jobs(codes, (1.5, 3.0, 4.5), 2, np.random.default_rng(seed() + 21))
    model_results(jobs)
    await env.run_jobs(jobs, 380_000)
    check_results(jobs, dut._log)
    dut._log.info("iterations seen: %s", sorted({job.expected["iters"] for job in jobs}))
    watch.log(dut._log)
    assert watch.front_pairs and watch.back_pairs, "no pass read two other halves"
    assert watch.half_c_waits, "no pass waited for a half-C write"


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def w3_noise_free(dut):
    """Clean codewords of every weight-3 code decode in one iteration."""
    await clean_frames(dut, W3_CODES, 22, 90_000)


@cocotb.test(timeout_time=250_000 * CLK_NS, timeout_unit="ns")
async def w2_w3_interleave(dut):
    """Weight-2 and weight-3 frames alternating, so the two decoder slots interleave the
    two kinds layer by layer."""
    env, codes = await setup(dut, ["n192_r12", "w3_n192_r12", "n384_r56", "w3_c1"])
    nrng = np.random.default_rng(seed() + 23)
    jobs = []
    for repeat in range(3):
        for index in (0, 1, 2, 3):
            code = codes[index]
            if repeat == 2:
                llr = noise_llrs(code, 1, nrng)[0]
            else:
                llr = codeword_llrs(code, 1, 2.0 + repeat, nrng)[0]
            jobs.append(Job(index, code, llr, 6, 10 + repeat))
    model_results(jobs)
    env.data_ready_rate = 0.8
    await env.run_jobs(jobs, 240_000)
    check_results(jobs, dut._log)
    assert env.most_running >= 2, "the two decoder slots never held frames at the same time"


@cocotb.test(timeout_time=150_000 * CLK_NS, timeout_unit="ns")
async def w3_row_weight_12_then_3(dut):
    """The mixed code with a row of weight 12 and a weight-3 code with rows of weight 3, back to back."""
    await two_codes_in_turn(dut, ["w3_mixed_rw12", "w3_n384_r13"], 3, 1.5, 0.75, 24)


@cocotb.test(timeout_time=120_000 * CLK_NS, timeout_unit="ns")
async def c1_alone_and_interleaved(dut):
    """The review's C-1 code: one frame at a time, where the syndrome guard holds the next
    iteration, then beside a weight-2 frame. The layer's assertion checks that no decision
    write meets the slot's syndrome reads."""
    env, codes = await setup(dut, ["w3_c1", "n192_r12"])
    watch = LayerWatch(dut)
    nrng = np.random.default_rng(seed() + 25)
    code = codes[0]
    alone = noise_then_codeword(code, 3.0, 10, nrng)
    beside = [
        Job(0, code, noise_llrs(code, 1, nrng)[0], 5, 6),
        Job(1, codes[1], noise_llrs(codes[1], 1, nrng)[0], 8, 6),
        Job(0, code, codeword_llrs(code, 1, 2.5, nrng)[0], 10, 6),
    ]
    model_results(alone + beside)
    for job in alone:
        await env.run_jobs([job], 30_000)
    await env.run_jobs(beside, 60_000)
    check_results(alone + beside, dut._log)
    watch.log(dut._log)
    assert watch.guard_holds, "the syndrome guard never held a pass"


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def mixed_lone_frames(dut):
    """w3_mixed_rw12 one frame at a time. Its layer 0 of weight 12 shares late entries with
    the last layer, so the next iteration's layer 0 issues before the last layer's decision
    reads, which must still see the messages that its message reads saw."""
    await lone_frames(dut, "w3_mixed_rw12", 28, 2.5, 8, 25_000)


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def w3_convergence_spread(dut):
    """Weight-3 frames that converge at many iterations, so early stop drops the next
    iteration's passes in mid-flight."""
    await convergence_over(dut, "w3_n192_r12", np.linspace(1.6, 2.4, 6), 26)


@cocotb.test(timeout_time=120_000 * CLK_NS, timeout_unit="ns")
async def w3_abort_mid_decode(dut):
    """Weight-3 frames aborted in mid-decode and while their entries are read, each
    followed by frames that must match the model."""
    env, codes = await setup(dut, ["w3_c1", "w3_n192_r12"])
    nrng = np.random.default_rng(seed() + 27)
    victims = [Job(0, codes[0], noise_llrs(codes[0], 1, nrng)[0], 30, 6),
               Job(1, codes[1], noise_llrs(codes[1], 1, nrng)[0], 30, 6)]
    neighbour = Job(1, codes[1], codeword_llrs(codes[1], 1, 2.5, nrng)[0], 10, 6)
    after = [Job(0, codes[0], codeword_llrs(codes[0], 1, 3.0, nrng)[0], 10, 6),
             Job(1, codes[1], codeword_llrs(codes[1], 1, 3.0, nrng)[0], 10, 6)]
    await abort_twice(env, victims, neighbour, after, (1700, 3))


# builds
# The tests run in four parts side by side, because one run of all of them on Verilator
# came close to its time limit on a loaded machine. By the times of their tests there,
# each part runs for 640 to 870 s on Verilator.
PARTS = {
    "sweep": ["w3_noise_sweep"],
    "interleave": ["w2_w3_interleave", "mixed_lone_frames", "w3_noise_free"],
    "guard": ["c1_alone_and_interleaved", "w3_row_weight_12_then_3"],
    "stop": ["w3_convergence_spread", "w3_abort_mid_decode"],
}


def part_cases(part):
    """The part's tests, after checking that the parts together hold every test of the file once."""
    defined = re.findall(r"^async def (\w+)\(dut\)", Path(__file__).read_text(), re.MULTILINE)
    listed = [name for names in PARTS.values() for name in names]
    assert sorted(listed) == sorted(defined), f"parts {sorted(listed)} against tests {sorted(defined)}"
    return PARTS[part]


@pytest.mark.unit
@pytest.mark.slow
@pytest.mark.parametrize("part", list(PARTS))
def test_kl_decoder_w3(part):
    run(f"w3_{part}", module="test_kl_decoder_w3", testcase=part_cases(part))


# the name of a parametrized test does not end in _verilator, so the marker is set here
@pytest.mark.unit
@pytest.mark.verilator
@pytest.mark.parametrize("part", list(PARTS))
def test_kl_decoder_w3_verilator(part):
    run(f"w3_verilator_{part}", sim="verilator", module="test_kl_decoder_w3", testcase=part_cases(part))
