"""Top-level tests of klatovy_ldpc, run on the simulator (or Verilator with KL_SIM=verilator)."""

import pytest

import top_run


def run(testcase, timeout_s=1200, extra_env=None):
    return top_run.run("top_tests", testcase, timeout_s=timeout_s, extra_env=extra_env)


pytestmark = pytest.mark.top


def test_registers():
    run("RegisterTest")


@pytest.mark.slow
def test_decode_sweep():
    run("DecodeSweepTest")


def test_encode():
    run("EncodeTest")


@pytest.mark.slow
def test_punctured_and_shortened():
    run("PunctureShortenTest")


@pytest.mark.slow
def test_row_weight_12_then_3():
    run("RowWeightTest")


def test_harq_same_slot():
    run("HarqTest")


@pytest.mark.slow
def test_read_errors():
    run("ReadErrorTest")


@pytest.mark.slow
def test_abort():
    run("AbortTest")


def test_completion_after_write_response():
    run("CompletionOrderTest")


@pytest.mark.slow
def test_descriptor_read_error():
    run("DescriptorErrorTest")


@pytest.mark.slow
def test_flush():
    run("FlushTest")


@pytest.mark.slow
def test_completion_ring_full():
    run("CompletionRingTest")


@pytest.mark.slow
def test_bad_descriptors():
    run("BadDescriptorTest")


def test_reset_in_traffic():
    run("ResetTest")


@pytest.mark.slow
def test_throughput():
    figure = top_run.BUILD / "ThroughputTest" / "throughput.txt"
    try:
        run("ThroughputTest", timeout_s=3600, extra_env={"KL_THROUGHPUT_FILE": str(figure)})
    finally:
        if figure.is_file():
            print(f"cycles per frame at 6 iterations: {figure.read_text().strip()}")


@pytest.mark.slow
def test_acceptance_200_frames():
    run("AcceptanceTest", timeout_s=7200)


def test_decode_corners():
    run("DecodeCornerTest")


def test_queue_corners():
    run("QueueCornerTest")


def test_abort_phases():
    run("AbortPhaseTest")


def test_abort_early_in_decoding():
    run("AbortEarlyDecodingTest")


@pytest.mark.slow
def test_race_corners():
    run("RaceCornerTest")
