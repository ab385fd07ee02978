"""Release tests of klatovy_ldpc: races at the ports and randomized mixed traffic."""

import os

import pytest

import top_run


SEED = int(os.environ.get("KL_SEED", "1"))


def run(testcase, timeout_s=1200, seed=None):
    return top_run.run("release_tests", testcase, seed=SEED if seed is None else seed, timeout_s=timeout_s)


pytestmark = pytest.mark.top


@pytest.mark.slow
def test_abort_races_completion():
    run("AbortRaceTest")


@pytest.mark.slow
def test_ring_head_during_descriptor_read():
    run("RingHeadRaceTest")


def test_irq_clear_races_set():
    run("IrqClearRaceTest")


@pytest.mark.slow
def test_reset_after_quiesce_memory_running():
    run("QuiesceResetTest")


@pytest.mark.slow
def test_completion_ready_while_ring_full():
    run("CompletionFullTest")


@pytest.mark.slow
def test_mixed_traffic():
    run("MixedTrafficTest")


@pytest.mark.slow
def test_mixed_traffic_long():
    run("MixedTrafficLongTest", timeout_s=7200)


@pytest.mark.slow
def test_harq_code_change():
    run("HarqCodeChangeTest")


@pytest.mark.slow
def test_flush_then_descriptor_error():
    run("FlushThenDescErrorTest")


def test_descriptor_error_then_flush():
    run("DescErrorThenFlushTest")


def test_invalidate_during_encode():
    run("InvalidateDuringEncodeTest")


def test_punctured_decode_on_last_slot():
    run("PuncturedLastSlotTest")


def test_slot_invalidate_at_combine_dispatch():
    run("SlotInvalidateAtDispatchTest")


# the seed sets the random start state of every register as well as the stimulus
@pytest.mark.parametrize("seed", (2, 3, 4, 5))
def test_random_start_state(seed):
    run("RandomStartTest", seed=seed)

