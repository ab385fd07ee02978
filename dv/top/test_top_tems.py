"""Top-level tests of the trellis-EMS check node."""

import pytest

import top_run
from test_top_w3 import check_shards, run_shard

ACCEPTANCE_FRAMES = 100
ACCEPTANCE_SHARDS = 11


def run(testcase, folder=None, timeout_s=1200, extra_env=None):
    return top_run.run("tems_tests", testcase, folder=folder, timeout_s=timeout_s, extra_env=extra_env)


pytestmark = pytest.mark.top


def test_tems_registers():
    run("TemsRegisterTest")


def test_tems_decode_sweep():
    run("TemsDecodeSweepTest")


@pytest.mark.slow
def test_tems_encode():
    run("TemsEncodeTest")


def test_tems_interleave_with_ems():
    run("TemsInterleaveTest")


@pytest.mark.slow
def test_tems_harq_abort_early_stop():
    run("TemsHarqAbortTest")


def test_tems_per_code_offset():
    run("TemsOffsetTest")


@pytest.mark.slow
def test_tems_reset_while_decoding():
    run("TemsResetTest")


@pytest.mark.slow
@pytest.mark.parametrize("shard", range(ACCEPTANCE_SHARDS))
def test_tems_acceptance_100_frames(shard):
    run_shard(run, "TemsAcceptanceTest", ACCEPTANCE_FRAMES, ACCEPTANCE_SHARDS, shard, timeout_s=7200)


def test_tems_acceptance_shards_cover_every_frame():
    check_shards(ACCEPTANCE_FRAMES, ACCEPTANCE_SHARDS)


@pytest.mark.slow
@pytest.mark.parametrize("stream", ["t_n384_r56_w3", "t_n384_rw22", "t_n192_r12", "n192_r12,t_n384_r56_w3"])
def test_tems_throughput(stream):
    label = stream.replace(",", "_and_")
    folder = f"TemsThroughputTest_{label}"
    figure = top_run.BUILD / folder / "throughput.txt"
    try:
        run("TemsThroughputTest", folder, timeout_s=5400,
            extra_env={"KL_THROUGHPUT_FILE": str(figure), "KL_TEMS_THROUGHPUT_CODES": stream})
    finally:
        if figure.is_file():
            print(f"{stream}: {figure.read_text().strip()} cycles per frame at 6 iterations (make test-slow)")
    assert figure.is_file(), f"no throughput figure written for {stream}"
