"""Gate-level decodes (make gate-sim), recorded on the RTL and replayed on the netlist, kept out of make test by the file name."""

import os
from pathlib import Path

import pytest

import kl_sim
import replay_check

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BUILD = REPO / os.environ.get("KL_BUILD_DIR", "build")
TOP = "klatovy_ldpc"
TOP_FILES = "rtl/klatovy_ldpc.f"
NETLIST = BUILD / "synth" / TOP / f"{TOP}.v"

# ASAP7 cell models from the platform, RVT only, with empty modules for the physical cells
CELL_MODELS = Path(os.path.expandvars("$FLOW_HOME/platforms/asap7/verilog/stdcell"))

REWRITE = {"COCOTB_REWRITE_ASSERTION_FILES": "gate_tests.py top_tests.py env.py sequences.py axi_checker.py"}

# One simulation per code, each in its own folder, so that pytest -n can run them side by side
CODES = os.environ.get("KL_GATE_CODES", "").split()

# Replay on the netlist, or with KL_GATE_REPLAY_ON=rtl on the RTL, to try the replay itself
REPLAY_ON = os.environ.get("KL_GATE_REPLAY_ON", "netlist")
TIMEOUT_S = int(os.environ.get("KL_GATE_TIMEOUT_S", "14400"))
THREADS = os.environ.get("KL_GATE_THREADS")


def netlist_sources():
    """The netlist with its cell and macro models, refused when it is missing or older than its RTL."""
    if not NETLIST.is_file():
        raise AssertionError(f"no netlist at {NETLIST}, run make synth")
    rtl, _, _ = kl_sim.expand_sources([TOP_FILES])
    built = NETLIST.stat().st_mtime
    newer = [path for path in rtl + [REPO / TOP_FILES] if path.stat().st_mtime > built]
    if newer:
        raise AssertionError(f"netlist {NETLIST} is older than {newer[0]}, run make synth")

    if "$" in str(CELL_MODELS) or not CELL_MODELS.is_dir():
        raise AssertionError(f"cell models not found at {CELL_MODELS} (FLOW_HOME)")
    cells = sorted(CELL_MODELS.glob("asap7sc7p5t_*_RVT_*.v"))
    if len(cells) != 5:
        raise AssertionError(f"expected the 5 RVT cell model files in {CELL_MODELS}, found {len(cells)}")
    return ["rtl/kl_pkg.sv", "rtl/ram_models.f"] + cells + [CELL_MODELS / "empty.v", NETLIST]


def test_gate_codes_given():
    assert CODES, "KL_GATE_CODES names no code"


def record(code, folder):
    """The decode of code on the RTL, recorded into folder; it must pass its model comparison."""
    kl_sim.run_cocotb(
        TOP, [TOP_FILES], "gate_tests", HERE, folder / "record", seed=1,
        testcase="GateDecodeTest", timeout_s=TIMEOUT_S,
        extra_env={**REWRITE, "KL_GATE_CODES": code, "KL_GATE_RECORD": str(folder)},
        compiled=os.environ.get("KL_TOP_COMPILED", "1") != "0",
    )


def replay(folder):
    if REPLAY_ON == "netlist":
        sources = netlist_sources()
    elif REPLAY_ON == "rtl":
        sources = [TOP_FILES]
    else:
        raise AssertionError(f"KL_GATE_REPLAY_ON is {REPLAY_ON}, not netlist or rtl")
    log = kl_sim.run_plain(
        "tb_gate_replay", sources + [HERE / "tb_gate_replay.sv"], folder / f"replay_{REPLAY_ON}",
        plusargs=[f"replay_dir={folder}"], timeout_s=TIMEOUT_S, specify=False, threads=THREADS,
    )
    timing = log.parent / "time.txt"
    if timing.is_file():
        print(f"replay on the {REPLAY_ON}: {timing.read_text().strip()}")


@pytest.mark.parametrize("code", CODES)
def test_gate_decode(code):
    folder = BUILD / "gate" / "decode" / code
    for name in ("inputs.hex", "expected.json", "cycles.txt", "writes.txt"):
        (folder / name).unlink(missing_ok=True)
    record(code, folder)
    replay(folder)
    problems = replay_check.check(folder)
    assert not problems, f"{len(problems)} problems in the replay on the {REPLAY_ON}:\n  " + "\n  ".join(problems)
