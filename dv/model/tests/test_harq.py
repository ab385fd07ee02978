"""HARQ slot rules: NEW, COMBINE, saturation and valid bits."""

import numpy as np

from klmodel.harq import Harq
from klmodel.ratematch import LLR_LIMIT


def test_new_copies_and_sets_valid():
    harq = Harq()
    harq.store(3, np.array([5, -5, 0]), combine=False)
    assert harq.valid[3] and harq.valid_mask() == 1 << 3
    assert list(harq.values[3, :3]) == [5, -5, 0]


def test_combine_on_invalid_slot_acts_as_new():
    harq = Harq()
    harq.values[4, :3] = [100, 100, 100]
    result = harq.store(4, np.array([1, 2, 3]), combine=True)
    assert list(result) == [1, 2, 3]
    assert harq.valid[4]


def test_combine_saturates_and_never_wraps():
    harq = Harq()
    harq.store(0, np.array([127, -127, 100, -100, 60]), combine=False)
    result = harq.store(0, np.array([127, -127, 100, -100, -70]), combine=True)
    assert list(result) == [127, -127, 127, -127, -10]
    for _ in range(10):
        result = harq.store(0, np.array([127, -127, 127, -127, 127]), combine=True)
    assert np.all(np.abs(result) <= LLR_LIMIT)
    assert list(result) == [127, -127, 127, -127, 127]


def test_release_of_new_clears_valid_and_combine_keeps_it():
    harq = Harq()
    harq.store(1, np.array([1]), combine=False)
    harq.store(2, np.array([1]), combine=False)
    harq.release(1, combine=False)
    harq.release(2, combine=True)
    assert not harq.valid[1] and harq.valid[2]
    assert harq.store(1, np.array([7]), combine=True)[0] == 7


def test_copy_is_independent():
    harq = Harq()
    harq.store(5, np.array([9]), combine=False)
    other = harq.copy()
    other.store(5, np.array([9]), combine=True)
    assert harq.values[5, 0] == 9 and other.values[5, 0] == 18
