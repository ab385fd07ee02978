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


CI_TARGETS = REPO / "dv" / "ci_targets.txt"


def pytest_addoption(parser):
    parser.addoption(
        "--ci-target", choices=("test", "coverage"),
        help="keep the tests that dv/ci_targets.txt gives to this make target, and the unlisted ones",
    )


def read_ci_targets(path=CI_TARGETS):
    targets = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if len(fields) != 2 or fields[1] not in ("test", "coverage"):
            raise pytest.UsageError(f"{path.name}:{number}: expected a test or folder, then test or coverage")
        name, target = fields
        where = REPO / name.split("::", 1)[0]
        if not where.exists():
            raise pytest.UsageError(f"{path.name}:{number}: {name} does not exist")
        if where.is_dir() and not name.endswith("/"):
            name += "/"
        targets[name] = target
    return targets


def ci_target_of(nodeid, targets):
    # the longest listed name decides, so a test line overrides its file and a file its folder
    def listed(name):
        if name.endswith("/"):
            return nodeid.startswith(name)
        return nodeid == name or nodeid.startswith(name + "::") or nodeid.startswith(name + "[")

    names = [name for name in targets if listed(name)]
    return targets[max(names, key=len)] if names else None


def pytest_configure(config):
    config.addinivalue_line(
        "markers", "known_issue(reason): a known failure, reported as xfail without failing the run"
    )
    config.addinivalue_line("markers", "slow: long test, run by make test-slow only")
    config.addinivalue_line("markers", "unit: unit-level testbench")
    config.addinivalue_line("markers", "top: top-level testbench")
    config.addinivalue_line(
        "markers", "verilator: a unit testbench forced onto Verilator, run by make test-slow only"
    )
    config.addinivalue_line(
        "markers", "compiled: a unit testbench run in the simulator's compiled mode (KL_SIM_COMPILED)"
    )


def pytest_pycollect_makeitem(collector, name, obj):
    # cocotb tests live in the same modules and only run inside the simulator
    if inspect.iscoroutinefunction(obj):
        return []
    return None


def check_listed_tests(targets, items):
    """A listed test that names nothing or is marked slow would silently run in neither target."""
    files = {item.nodeid.split("::", 1)[0] for item in items}
    for name in targets:
        if "::" not in name or name.split("::", 1)[0] not in files:
            continue
        matches = [item for item in items if ci_target_of(item.nodeid, {name: "test"})]
        if not matches:
            raise pytest.UsageError(f"{CI_TARGETS.name}: {name} names no collected test")
        for item in matches:
            if item.get_closest_marker("slow") is not None:
                raise pytest.UsageError(f"{CI_TARGETS.name}: {item.nodeid} is marked slow, so make ci never runs it")


def pytest_collection_modifyitems(config, items):
    target = config.getoption("--ci-target")
    if target:
        targets = read_ci_targets()
        check_listed_tests(targets, items)
        kept, moved = [], []
        for item in items:
            listed = ci_target_of(item.nodeid, targets)
            (moved if listed and listed != target else kept).append(item)
        if moved:
            config.hook.pytest_deselected(items=moved)
            items[:] = kept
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
def pytest_runtest_call(item):
    # the harness reads the variable, so it is set for this test alone
    if item.get_closest_marker("compiled") is None:
        yield
        return
    before = os.environ.get("KL_SIM_COMPILED")
    os.environ["KL_SIM_COMPILED"] = "1"
    try:
        yield
    finally:
        if before is None:
            del os.environ["KL_SIM_COMPILED"]
        else:
            os.environ["KL_SIM_COMPILED"] = before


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
