# The accuracy study runs end to end on a few frames
import os
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
BUILD = Path(os.environ.get("KL_BUILD_DIR", ROOT / "build"))


@pytest.mark.slow
def test_accuracy_script_smoke():
    out = BUILD / "model" / "accuracy_smoke"
    result = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "model" / "accuracy.py"), "--frames", "100", "--offsets", "2,3",
         "--ebn0", "1.5,3.0", "--iterations", "6", "--jobs", "2", "--parts", "release,w3", "--out", str(out)],
        capture_output=True, text=True, timeout=900,
    )
    assert result.returncode == 0, result.stderr
    table = out.with_suffix(".txt").read_text()
    assert "float sum-product" in table and "offset  3" in table
    assert out.with_suffix(".csv").read_text().count("\n") == 1 + 3 * 2
    # the weight-3 code at its default points and offsets, reported without a target
    assert "Column weight 3: code w3_n192_r12" in table and "No target is set" in table
    heavy = out.with_name(out.name + "_w3_n192_r12.csv").read_text()
    assert heavy.count("\n") == 1 + 8 * 5
    assert "T-EMS" not in table


@pytest.mark.slow
def test_accuracy_script_tems_parts():
    out = BUILD / "model" / "accuracy_tems_smoke"
    result = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "model" / "accuracy.py"), "--parts", "tems", "--tems-frames", "20",
         "--tems-offsets", "2,3", "--tems-ebn0", "t_n384_r56_w3=3.5,4.5", "--tems-ebn0", "t_n384_r56_ps=4.0",
         "--tems-ebn0", "t_n192_r12=1.5,2.5", "--tems-reference-ebn0", "t_n384_r56_w3=3.0,4.5",
         "--tems-reference-ebn0", "t_n384_r56_ps=", "--tems-reference-ebn0", "t_n192_r12=1.5,2.5",
         "--tems-reference-offsets", "3", "--iterations", "6", "--jobs", "2", "--out", str(out)],
        capture_output=True, text=True, timeout=900,
    )
    assert result.returncode == 0, result.stderr
    table = out.with_suffix(".txt").read_text()
    assert "float sum-product" in table and "Code n192_r12" not in table and "Column weight 3" not in table
    assert "T-EMS: code t_n384_r56_w3 against the float sum-product, 20 frames a point" in table
    assert "T-EMS: code t_n192_r12 against EMS on n192_r12" in table
    assert "  T-EMS, offset  3:" in table and "  EMS, offset  3:" in table and "  EMS, offset  2:" not in table
    assert "Worker time by part: " in table
    # two offsets at each T-EMS point and the reference at its own points, EMS apart from T-EMS on n192_r12
    assert out.with_name(out.name + "_t_n384_r56_w3.csv").read_text().count("\n") == 1 + 2 * 2 + 2
    assert out.with_name(out.name + "_t_n384_r56_ps.csv").read_text().count("\n") == 1 + 2
    assert out.with_name(out.name + "_t_n192_r12.csv").read_text().count("\n") == 1 + 2 * 2
    assert out.with_name(out.name + "_t_n192_r12_ems.csv").read_text().count("\n") == 1 + 2
    assert "Some crossings are not bracketed" in table


def test_unknown_part_is_refused():
    result = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "model" / "accuracy.py"), "--parts", "tems,everything"],
        capture_output=True, text=True, timeout=120,
    )
    assert result.returncode == 2 and "--parts" in result.stderr

