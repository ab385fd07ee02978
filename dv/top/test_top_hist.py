"""Top-level tests of the decode-outcome histograms."""

import os
from pathlib import Path

import pytest

import kl_sim

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BUILD = REPO / os.environ.get("KL_BUILD_DIR", "build") / "top"
SOURCES = ["rtl/klatovy_ldpc.f"]

# cocotb rewrites asserts in every imported module by default, which breaks galois's compiled code
REWRITE = {"COCOTB_REWRITE_ASSERTION_FILES": "hist_tests.py top_tests.py env.py sequences.py axi_checker.py"}

pytestmark = pytest.mark.top


def run(testcase, seed=1, timeout_s=1200):
    folder = testcase if seed == 1 else f"{testcase}_seed{seed}"
    return kl_sim.run_cocotb(
        "klatovy_ldpc", SOURCES, "hist_tests", HERE, BUILD / folder, seed=seed,
        testcase=testcase, timeout_s=timeout_s, extra_env=REWRITE,
    )


def test_hist_registers():
    run("HistRegisterTest")


def test_hist_traffic_three_codes():
    run("HistTrafficTest")


@pytest.mark.slow
def test_hist_traffic_long():
    run("HistTrafficLongTest", timeout_s=7200)


def test_hist_ctrl_in_traffic():
    run("HistControlTest")


def test_hist_clear_races_events():
    run("HistClearRaceTest")


def test_hist_read_clear_races_events():
    run("HistReadClearTest")


# the seed also sets the random start state of every register and RAM
@pytest.mark.parametrize("seed", [1, 2, 4])
def test_hist_reads_after_reset(seed):
    run("HistResetTest", seed=seed)


def test_hist_back_to_back_events():
    run("HistBackToBackTest")


def test_hist_event_queue_backlog():
    run("HistEventQueueTest")


def test_hist_combine_after_failed_new():
    run("HistReadErrorTest")
