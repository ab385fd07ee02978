"""Top-level tests again with the ASAP7 macro models in place of the large flop arrays."""

import pytest

import top_run


MACRO_SOURCES = top_run.SOURCES + ["rtl/ram_models.f"]
MACRO_BUILD = top_run.BUILD / "macros"


def run(testcase):
    return top_run.run(
        "top_tests", testcase, sources=MACRO_SOURCES, build=MACRO_BUILD, defines={"KL_ASAP7_MACROS": None}
    )


pytestmark = pytest.mark.top


@pytest.mark.slow
def test_decode_sweep_macros():
    run("DecodeSweepTest")


@pytest.mark.slow
def test_harq_same_slot_macros():
    run("HarqTest")


def test_reset_in_traffic_macros():
    run("ResetTest")
