"""Release tests of klatovy_ldpc: races at the ports and randomized mixed traffic."""

import os
from pathlib import Path

import pytest

import kl_sim

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BUILD = REPO / os.environ.get("KL_BUILD_DIR", "build") / "top"
SOURCES = ["rtl/klatovy_ldpc.f"]
SEED = int(os.environ.get("KL_SEED", "1"))

# cocotb rewrites asserts in every imported module by default, which breaks galois's compiled code
REWRITE = {"COCOTB_REWRITE_ASSERTION_FILES": "release_tests.py top_tests.py env.py sequences.py axi_checker.py"}
# unbuffered output keeps the log of a long run readable while it runs
UNBUFFERED = {"PYTHONUNBUFFERED": "1"}

pytestmark = pytest.mark.top


def run(testcase, timeout_s=1200, seed=None):
    seed = SEED if seed is None else seed
    folder = testcase if seed == 1 else f"{testcase}_seed{seed}"
    return kl_sim.run_cocotb(
        "klatovy_ldpc", SOURCES, "release_tests", HERE, BUILD / folder, seed=seed,
        testcase=testcase, timeout_s=timeout_s, extra_env={**REWRITE, **UNBUFFERED},
    )


def test_abort_races_completion():
    run("AbortRaceTest")


def test_ring_head_during_descriptor_read():
    run("RingHeadRaceTest")


def test_irq_clear_races_set():
    run("IrqClearRaceTest")


def test_reset_after_quiesce_memory_running():
    run("QuiesceResetTest")


def test_completion_ready_while_ring_full():
    run("CompletionFullTest")


def test_mixed_traffic():
    run("MixedTrafficTest")


@pytest.mark.slow
def test_mixed_traffic_long():
    run("MixedTrafficLongTest", timeout_s=7200)


def test_harq_code_change():
    run("HarqCodeChangeTest")


def test_flush_then_descriptor_error():
    run("FlushThenDescErrorTest")


def test_descriptor_error_then_flush():
    run("DescErrorThenFlushTest")


# the seed sets the random start state of every register as well as the stimulus
@pytest.mark.parametrize("seed", (2, 3, 4, 5))
def test_random_start_state(seed):
    run("RandomStartTest", seed=seed)

