"""Top-level tests of codes with column weight 3."""

import pytest

import top_run


def run(testcase, folder=None, timeout_s=1200, extra_env=None):
    return top_run.run("w3_tests", testcase, folder=folder, timeout_s=timeout_s, extra_env=extra_env)


pytestmark = pytest.mark.top


def test_w3_registers():
    run("Weight3RegisterTest")


@pytest.mark.slow
def test_w3_decode_sweep():
    run("Weight3DecodeSweepTest")


def test_w3_encode():
    run("Weight3EncodeTest")


def test_w3_interleave_with_weight_2():
    run("Weight3InterleaveTest")


def test_w3_syndrome_guard():
    run("Weight3SyndromeGuardTest")


@pytest.mark.slow
def test_w3_harq_abort_early_stop():
    run("Weight3HarqAbortTest")


def test_w3_code_rewrite_under_job():
    run("Weight3CodeRewriteTest")


def test_w3_invalidate_during_load():
    run("Weight3InvalidateDuringLoadTest")


ACCEPTANCE_FRAMES = 100
ACCEPTANCE_SHARDS = 5


def shard_frames(frames, shards):
    """Frame numbers of each shard, every shards-th frame from the shard's own first. With a shard
    count that shares no factor with the number of codes or rings, each shard holds every code,
    ring and Eb/N0 point."""
    return [list(range(shard, frames, shards)) for shard in range(shards)]


def run_shard(run, testcase, frames, shards, shard, timeout_s):
    numbers = shard_frames(frames, shards)[shard]
    folder = f"{testcase}_shard{shard}"
    extra_env = {"KL_ACCEPTANCE_TOTAL": str(frames), "KL_ACCEPTANCE_FRAMES": ",".join(map(str, numbers))}
    return run(testcase, folder, timeout_s=timeout_s, extra_env=extra_env)


def check_shards(frames, shards):
    numbers = sorted(number for shard in shard_frames(frames, shards) for number in shard)
    assert numbers == list(range(frames)), f"the {shards} shards do not take each of {frames} frames once"


def test_w3_acceptance_shards_cover_every_frame():
    check_shards(ACCEPTANCE_FRAMES, ACCEPTANCE_SHARDS)


@pytest.mark.slow
@pytest.mark.parametrize("shard", range(ACCEPTANCE_SHARDS))
def test_w3_acceptance_100_frames(shard):
    run_shard(run, "Weight3AcceptanceTest", ACCEPTANCE_FRAMES, ACCEPTANCE_SHARDS, shard, timeout_s=7200)


@pytest.mark.slow
@pytest.mark.parametrize("code", ["w3_n192_r12", "w3_c1"])
def test_w3_throughput(code):
    folder = f"Weight3ThroughputTest_{code}"
    figure = top_run.BUILD / folder / "throughput.txt"
    try:
        run("Weight3ThroughputTest", folder, timeout_s=3600,
            extra_env={"KL_THROUGHPUT_FILE": str(figure), "KL_W3_THROUGHPUT_CODE": code})
    finally:
        if figure.is_file():
            print(f"{code}: {figure.read_text().strip()} cycles per frame at 6 iterations (make test-slow)")
    assert figure.is_file(), f"no throughput figure written for {code}"
