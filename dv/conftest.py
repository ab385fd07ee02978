# Shared pytest set-up: import paths and markers
import inspect
import os
import resource
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parent.parent
for folder in (REPO / "tools", REPO / "dv" / "model", REPO / "dv"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))


def pytest_configure(config):
    config.addinivalue_line(
        "markers", "known_issue(reason): a known failure, reported as xfail without failing the run"
    )
    config.addinivalue_line("markers", "slow: long test, left out of make test")
    config.addinivalue_line("markers", "unit: unit-level testbench")
    config.addinivalue_line("markers", "top: top-level testbench")
    config.addinivalue_line(
        "markers", "verilator: the Verilator run of a testbench, part of make coverage rather than make test"
    )


def pytest_pycollect_makeitem(collector, name, obj):
    # cocotb tests live in the same modules and only run inside the simulator
    if inspect.iscoroutinefunction(obj):
        return []
    return None


def pytest_collection_modifyitems(config, items):
    for item in items:
        if item.name.endswith("_verilator"):
            item.add_marker(pytest.mark.verilator)
        marker = item.get_closest_marker("known_issue")
        if marker is None:
            continue
        reason = marker.args[0] if marker.args else marker.kwargs.get("reason", "")
        if not reason:
            raise pytest.UsageError(f"{item.nodeid}: known_issue needs a reason")
        item.add_marker(pytest.mark.xfail(reason=f"known issue: {reason}", strict=False))


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_protocol(item, nextitem):
    # CPU seconds of each test, the worker and its simulators together, one line a test
    target = os.environ.get("KL_TEST_CPU_FILE")
    if not target:
        yield
        return
    before = [resource.getrusage(who) for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN)]
    yield
    after = [resource.getrusage(who) for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN)]
    seconds = sum(end.ru_utime + end.ru_stime - start.ru_utime - start.ru_stime
                  for start, end in zip(before, after))
    simulator = os.environ.get("KL_SIM") or "default"
    with open(target, "a") as out:
        out.write(f"{item.nodeid}\t{simulator}\t{seconds:.1f}\n")
