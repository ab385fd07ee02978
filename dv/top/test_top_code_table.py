"""Top-level tests of the code table's locks, REASON 10 and CODE_COUNT reuse."""

import pytest

import top_run


def run(testcase):
    return top_run.run("code_table_tests", testcase)


pytestmark = pytest.mark.top


def test_code_table_locks():
    run("CodeTableLockTest")
