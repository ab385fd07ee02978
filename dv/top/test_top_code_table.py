"""Top-level tests of the code table's locks, REASON 10 and CODE_COUNT reuse."""

import os
from pathlib import Path

import pytest

import kl_sim

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BUILD = REPO / os.environ.get("KL_BUILD_DIR", "build") / "top"
SOURCES = ["rtl/klatovy_ldpc.f"]

# cocotb rewrites asserts in every imported module by default, which breaks galois's compiled code
REWRITE = {"COCOTB_REWRITE_ASSERTION_FILES": "code_table_tests.py top_tests.py env.py sequences.py axi_checker.py"}
UNBUFFERED = {"PYTHONUNBUFFERED": "1"}

pytestmark = pytest.mark.top


def run(testcase, folder=None, timeout_s=1200, extra_env=None):
    return kl_sim.run_cocotb(
        "klatovy_ldpc", SOURCES, "code_table_tests", HERE, BUILD / (folder or testcase), seed=1,
        testcase=testcase, timeout_s=timeout_s, extra_env={**REWRITE, **UNBUFFERED, **(extra_env or {})},
    )


def test_code_table_locks():
    run("CodeTableLockTest")
