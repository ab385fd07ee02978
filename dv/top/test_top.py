"""Top-level tests of klatovy_ldpc, run on the simulator (or Verilator with KL_SIM=verilator)."""

import pytest

import top_run
from test_top_w3 import check_shards, run_shard

# An odd shard count, so that each shard takes every one of the four codes and rings
ACCEPTANCE_FRAMES = 200
ACCEPTANCE_SHARDS = 9


def run(testcase, folder=None, timeout_s=1200, extra_env=None):
    return top_run.run("top_tests", testcase, folder=folder, timeout_s=timeout_s, extra_env=extra_env)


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


def test_acceptance_shards_cover_every_frame():
    check_shards(ACCEPTANCE_FRAMES, ACCEPTANCE_SHARDS)


@pytest.mark.slow
@pytest.mark.parametrize("shard", range(ACCEPTANCE_SHARDS))
def test_acceptance_200_frames(shard):
    run_shard(run, "AcceptanceTest", ACCEPTANCE_FRAMES, ACCEPTANCE_SHARDS, shard, timeout_s=7200)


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
