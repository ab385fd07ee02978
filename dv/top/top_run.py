"""Runs one top-level cocotb test of klatovy_ldpc on the simulator, or Verilator with KL_SIM=verilator."""

import json
import os
from pathlib import Path

import kl_sim

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
BUILD = REPO / os.environ.get("KL_BUILD_DIR", "build") / "top"
TOPLEVEL = "klatovy_ldpc"
SOURCES = ["rtl/klatovy_ldpc.f"]

# cocotb rewrites asserts in every imported module by default, which breaks galois's compiled code
SHARED_MODULES = ("top_tests.py", "env.py", "sequences.py", "axi_checker.py")

# unbuffered output keeps the log of a long run readable while it runs
UNBUFFERED = {"PYTHONUNBUFFERED": "1"}

# The simulator's compiled mode runs the top in about two thirds of the interpreter's CPU
# time. KL_TOP_COMPILED=0 goes back to the interpreter.
COMPILED = os.environ.get("KL_TOP_COMPILED", "1") != "0"


def run(test_module, testcase, seed=1, folder=None, timeout_s=1200, extra_env=None,
        sources=SOURCES, build=BUILD, defines=None):
    """Runs testcase of test_module in build/folder, by default the test's name with the seed
    appended when it is not 1, and prints the cover points the run hit."""
    folder = build / (folder or (testcase if seed == 1 else f"{testcase}_seed{seed}"))
    rewrite = " ".join(dict.fromkeys((f"{test_module}.py",) + SHARED_MODULES))
    env = {"COCOTB_REWRITE_ASSERTION_FILES": rewrite, **UNBUFFERED, **(extra_env or {})}
    try:
        return kl_sim.run_cocotb(
            TOPLEVEL, sources, test_module, HERE, folder, seed=seed, defines=defines,
            testcase=testcase, timeout_s=timeout_s, extra_env=env, compiled=COMPILED,
        )
    finally:
        print_cover(folder)


def print_cover(folder):
    files = sorted(folder.glob("*/cover.json"), key=lambda path: path.stat().st_mtime)
    if not files:
        print(f"no cover points written under {folder}")
        return
    counts = json.loads(files[-1].read_text())
    hit = {name: count for name, count in counts.items() if count}
    print(f"cover points hit in {files[-1]}: " + ", ".join(f"{name} {count}" for name, count in hit.items()))
