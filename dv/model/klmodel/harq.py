"""HARQ soft buffers: 32 slots of 2,304 saturating LLRs with a valid bit each."""

import numpy as np

from .ratematch import saturate

SLOTS = 32
SLOT_LENGTH = 2304


class Harq:
    def __init__(self):
        self.values = np.zeros((SLOTS, SLOT_LENGTH), dtype=np.int64)
        self.valid = np.zeros(SLOTS, dtype=bool)

    def copy(self):
        other = Harq()
        other.values = self.values.copy()
        other.valid = self.valid.copy()
        return other

    def store(self, slot, staging, combine):
        """Copy (NEW) or add (COMBINE) a staging buffer into a slot, and return its contents."""
        staging = np.asarray(staging, dtype=np.int64)
        length = len(staging)
        if combine and self.valid[slot]:
            self.values[slot, :length] = saturate(self.values[slot, :length] + staging)
        else:
            self.values[slot, :length] = staging
        self.valid[slot] = True
        return self.values[slot, :length].copy()

    def release(self, slot, combine):
        """A job gives its slot back without combining: a NEW clears the valid bit."""
        if not combine:
            self.valid[slot] = False

    def invalidate(self, slot):
        self.valid[slot] = False

    def valid_mask(self):
        return int(sum(1 << slot for slot in np.flatnonzero(self.valid)))
