"""Loaded into the simulator ahead of a mutant's tests, it sets each test's time-out from the clean run."""

import json
import os

from cocotb.regression import RegressionManager

LIMITS = json.loads(os.environ.get("KL_MUTANT_WATCHDOG") or "{}")

_register = RegressionManager.register_test


def _register_with_watchdog(self, test):
    # a test that the clean run did not time keeps its own time-out
    if test.name in LIMITS:
        test.timeout = (LIMITS[test.name], "ns")
    return _register(self, test)


RegressionManager.register_test = _register_with_watchdog
