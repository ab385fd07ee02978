"""Top-level tests of the trellis-EMS check node."""

import pytest

import top_run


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
def test_tems_acceptance_100_frames():
    run("TemsAcceptanceTest", timeout_s=10800)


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
