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
