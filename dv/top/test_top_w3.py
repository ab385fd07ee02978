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


@pytest.mark.slow
def test_w3_acceptance_100_frames():
    run("Weight3AcceptanceTest", timeout_s=7200)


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
