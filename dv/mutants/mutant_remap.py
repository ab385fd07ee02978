"""Pytest plug-in that runs a testbench against a copy of the RTL and logs each simulation."""

import inspect
import json
import os
import shutil
import subprocess
from pathlib import Path

import kl_sim

REPO = kl_sim.REPO
RTL = REPO / "rtl"


def _remap(path, rtl_copy):
    path = Path(path)
    try:
        return rtl_copy / path.relative_to(RTL)
    except ValueError:
        return path


def _file_list(sources, rtl_copy, out):
    """Write one .f list naming the copied RTL instead of rtl/, and return it with the file paths."""
    files, incdirs, defines = kl_sim.expand_sources(sources)
    files = [_remap(path, rtl_copy) for path in files]
    incdirs = [_remap(path, rtl_copy) for path in incdirs]
    lines = [f"+incdir+{path}" for path in incdirs]
    lines += [f"+define+{name}" if value is None else f"+define+{name}={value}"
              for name, value in defines.items()]
    lines += [str(path) for path in files]
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")
    return out, files, incdirs, defines


def _build_dir(build_dir, build_root):
    """Keep the test's own build folder where it already lies under build_root, else move it there.

    Tests read their simulator log back from the folder they chose, so its
    layout below the root is kept.
    """
    build_dir = build_dir.resolve()
    try:
        build_dir.relative_to(build_root)
        return build_dir
    except ValueError:
        pass
    try:
        return build_root / build_dir.relative_to(REPO / "build")
    except ValueError:
        return build_root / "other" / build_dir.name


def _build_check(toplevel, files, incdirs, defines, parameters, log):
    """Elaborate the copy with slang, independent of the simulator."""
    if shutil.which("slang") is None:
        return "no slang"
    cmd = ["slang", "--quiet", "--top", toplevel, "--timescale", "1ns/1ps"]
    cmd += [f"-I{path}" for path in incdirs]
    cmd += [f"-D{name}" if value is None else f"-D{name}={value}" for name, value in defines.items()]
    cmd += [f"-G{name}={value}" for name, value in (parameters or {}).items()]
    cmd += [str(path) for path in files]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=300)
    log.write_text(" ".join(cmd) + "\n" + result.stdout + result.stderr)
    return "ok" if result.returncode == 0 else "error"


def _outcome(message, started, rtl_copy):
    if "timed out after" in message:
        return "time-out"
    if message.startswith("failed tests:"):
        return "failed"
    if not started:
        return "build error"
    # an error line that points into the copied RTL is one of its own checks firing
    if str(rtl_copy) in message:
        return "assertion"
    return "error"


def _cocotb_started(build_dir):
    log = Path(build_dir) / "sim.log"
    if not log.is_file():
        return False
    text = log.read_text(errors="replace")
    return "cocotb" in text and "Running" in text


CURRENT = {"node": None, "known_issue": False}


def pytest_runtest_setup(item):
    CURRENT["node"] = item.nodeid
    CURRENT["known_issue"] = item.get_closest_marker("known_issue") is not None


def pytest_configure(config):
    rtl_copy = os.environ.get("KL_MUTANT_RTL")
    build_root = os.environ.get("KL_MUTANT_BUILD")
    report = os.environ.get("KL_MUTANT_REPORT")
    if not (rtl_copy and build_root and report):
        raise RuntimeError("mutant_remap needs KL_MUTANT_RTL, KL_MUTANT_BUILD and KL_MUTANT_REPORT")
    rtl_copy, build_root, report = Path(rtl_copy), Path(build_root).resolve(), Path(report)
    original = kl_sim.run_cocotb
    signature = inspect.signature(original)
    records = []

    def run_cocotb(*args, **kwargs):
        bound = signature.bind(*args, **kwargs)
        bound.apply_defaults()
        call = bound.arguments
        # a row may name the cocotb tests that kill it, so that only those run
        if os.environ.get("KL_MUTANT_TESTCASE"):
            call["testcase"] = os.environ["KL_MUTANT_TESTCASE"].split()
        # the watchdog module goes first, so that it sees every test as it is registered
        if os.environ.get("KL_MUTANT_WATCHDOG"):
            call["test_module"] = "mutant_watchdog," + call["test_module"]
        build_dir = _build_dir(Path(call["build_dir"]), build_root)
        file_list, files, incdirs, defines = _file_list(call["sources"], rtl_copy, build_dir / "sources.f")
        merged = dict(defines)
        merged.update(call["defines"] or {})
        record = {
            "node": CURRENT["node"], "known_issue": CURRENT["known_issue"],
            "toplevel": call["toplevel"], "testcase": call["testcase"], "build_dir": str(build_dir),
            "files": [str(path) for path in files],
            "build_check": _build_check(call["toplevel"], files, incdirs, merged, call["parameters"],
                                        build_dir / "slang.log"),
        }
        records.append(record)
        call["sources"] = [str(file_list)]
        call["build_dir"] = build_dir
        try:
            passed = original(**call)
        except AssertionError as err:
            message = str(err)
            started = _cocotb_started(build_dir / kl_sim._sim_name(call["sim"]))
            record["outcome"] = _outcome(message, started, rtl_copy)
            record["message"] = message[:4000]
            raise
        finally:
            report.write_text(json.dumps(records, indent=1))
        record["outcome"] = "passed"
        record["passed"] = passed
        report.write_text(json.dumps(records, indent=1))
        return passed

    kl_sim.run_cocotb = run_cocotb
    report.write_text("[]")
