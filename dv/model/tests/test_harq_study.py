"""HARQ capacity check on 300 model frames (the study script run as a test)."""

import pytest

import harq_study


@pytest.mark.slow
def test_combined_versions_decode_at_least_as_many_frames():
    counts = harq_study.study()
    print(counts)
    alone = [count for name, count in counts.items() if "alone" in name]
    combined = next(count for name, count in counts.items() if "combined" in name)
    assert combined >= max(alone), counts
