# The accuracy study runs end to end on a few frames
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]


@pytest.mark.slow
def test_accuracy_script_smoke():
    out = ROOT / "build" / "model" / "accuracy_smoke"
    result = subprocess.run(
        [sys.executable, str(ROOT / "dv" / "model" / "accuracy.py"), "--frames", "100", "--offsets", "2,3",
         "--ebn0", "1.5,3.0", "--iterations", "6", "--jobs", "2", "--out", str(out)],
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
