"""Top-level tests of decoding from 64-QAM symbol costs."""

import pytest

import top_run
from test_top_w3 import check_shards, run_shard

ACCEPTANCE_FRAMES = 100
ACCEPTANCE_SHARDS = 7


def run(testcase, folder=None, timeout_s=1200, extra_env=None):
    return top_run.run("qam_tests", testcase, folder=folder, timeout_s=timeout_s, extra_env=extra_env)


pytestmark = pytest.mark.top


def test_qam_decode():
    run("QamDecodeTest", timeout_s=2400)


def test_qam_errors():
    run("QamErrorTest", timeout_s=2400)


@pytest.mark.slow
def test_qam_decode_sweep():
    run("QamDecodeSweepTest", timeout_s=3600)


@pytest.mark.slow
def test_qam_long_jobs():
    run("QamLongJobTest", timeout_s=3600)


@pytest.mark.slow
def test_qam_interleave_with_bits():
    run("QamInterleaveTest", timeout_s=3600)


@pytest.mark.slow
def test_qam_encode_round_trip():
    run("QamEncodeTest", timeout_s=3600)


@pytest.mark.slow
@pytest.mark.parametrize("shard", range(ACCEPTANCE_SHARDS))
def test_qam_acceptance_100_frames(shard):
    run_shard(run, "QamAcceptanceTest", ACCEPTANCE_FRAMES, ACCEPTANCE_SHARDS, shard, timeout_s=7200)


def test_qam_acceptance_shards_cover_every_frame():
    check_shards(ACCEPTANCE_FRAMES, ACCEPTANCE_SHARDS)


@pytest.mark.slow
def test_qam_throughput():
    folder = "QamThroughputTest"
    figure = top_run.BUILD / folder / "throughput.txt"
    try:
        run("QamThroughputTest", folder, timeout_s=5400, extra_env={"KL_THROUGHPUT_FILE": str(figure)})
    finally:
        if figure.is_file():
            print(f"n192_r12 from symbol costs: {figure.read_text().strip()} cycles per frame at 6 iterations")
    assert figure.is_file(), "no throughput figure written"
