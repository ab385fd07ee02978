"""Top-level tests of codes with column weight 3."""

import os
from pathlib import Path

import pytest

import kl_sim

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BUILD = REPO / os.environ.get("KL_BUILD_DIR", "build") / "top"
SOURCES = ["rtl/klatovy_ldpc.f"]

# cocotb rewrites asserts in every imported module by default, which breaks galois's compiled code
REWRITE = {"COCOTB_REWRITE_ASSERTION_FILES": "w3_tests.py top_tests.py env.py sequences.py axi_checker.py"}
UNBUFFERED = {"PYTHONUNBUFFERED": "1"}

pytestmark = pytest.mark.top


def run(testcase, folder=None, timeout_s=1200, extra_env=None):
    return kl_sim.run_cocotb(
        "klatovy_ldpc", SOURCES, "w3_tests", HERE, BUILD / (folder or testcase), seed=1,
        testcase=testcase, timeout_s=timeout_s, extra_env={**REWRITE, **UNBUFFERED, **(extra_env or {})},
    )


def test_w3_registers():
    run("Weight3RegisterTest")


def test_w3_decode_sweep():
    run("Weight3DecodeSweepTest")


def test_w3_encode():
    run("Weight3EncodeTest")


def test_w3_interleave_with_weight_2():
    run("Weight3InterleaveTest")


def test_w3_syndrome_guard():
    run("Weight3SyndromeGuardTest")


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
    figure = BUILD / folder / "throughput.txt"
    try:
        run("Weight3ThroughputTest", folder, timeout_s=3600,
            extra_env={"KL_THROUGHPUT_FILE": str(figure), "KL_W3_THROUGHPUT_CODE": code})
    finally:
        if figure.is_file():
            print(f"{code}: {figure.read_text().strip()} cycles per frame at 6 iterations (make test-slow)")
    assert figure.is_file(), f"no throughput figure written for {code}"
