"""Top-level tests of the decode-outcome histograms."""

import pytest

import top_run


def run(testcase, seed=1, timeout_s=1200):
    return top_run.run("hist_tests", testcase, seed=seed, timeout_s=timeout_s)


pytestmark = pytest.mark.top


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
