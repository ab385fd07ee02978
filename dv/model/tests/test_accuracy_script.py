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


def test_accuracy_script_qam_part():
    out = BUILD / "model" / "accuracy_qam_smoke"
    result = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "model" / "accuracy.py"), "--parts", "qam", "--qam-frames", "4",
         "--qam-ebn0", "6.0,9.0", "--qam-float-ebn0", "6.0", "--qam-bits-ebn0", "9.0", "--qam-scales", "2,4",
         "--qam-offsets", "3", "--qam-bit-offsets", "1,2", "--qam-float-costs", "--iterations", "3", "--jobs", "1",
         "--out", str(out)],
        capture_output=True, text=True, timeout=300,
    )
    assert result.returncode == 0, result.stderr
    table = out.with_suffix(".txt").read_text()
    assert "64-QAM with Gray labels over AWGN: code n192_r12, 4 frames a point, iteration limit 3" in table
    assert "costs 4 nearest o3" in table and "bits o2" in table and "float costs 2 nearest" in table
    assert "Code n192_r12" not in table and "T-EMS" not in table
    rows = out.with_name(out.name + "_qam_n192_r12.csv").read_text().splitlines()
    # two quantizers at two points, two bit offsets at one point, the float decoder and its two quantized
    # inputs at one point
    assert len(rows) == 1 + 2 * 2 + 2 + 1 + 2
    assert sum(int(row.split(",")[5]) for row in rows[1:]) == 4 * 9


def test_qam_rounding_is_checked():
    result = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "model" / "accuracy.py"), "--parts", "qam", "--qam-rounding", "odd"],
        capture_output=True, text=True, timeout=120,
    )
    assert result.returncode == 2 and "--qam-rounding" in result.stderr
