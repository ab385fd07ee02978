# A row store taken again around the last output of the row that held it
import os
import random
from pathlib import Path

import cocotb
import pytest

import kl_sim
from test_kl_cnp import Bench, out_start, rows_of, seed

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_cnp"
SOURCES = ["rtl/kl_cnp.f"]
LEAD = 33


@cocotb.test(timeout_time=400, timeout_unit="us")
async def weight3_then_weight4_pairs(dut):
    """A weight-3 row and two weight-4 rows offered together, so that the third row may
    take the first row's store close to the first row's last output."""
    rng = random.Random(seed() + 21)
    bench = Bench(dut, rng, lead=LEAD)
    await bench.reset()
    reuse = []
    for _ in range(6):
        rows = rows_of(rng, len(bench.rows), [3, 4, 4], kinds=("random", "short"))
        accepts = await bench.run(rows, [bench.cycle] * len(rows))
        last_start = accepts[0] + LEAD + out_start(3, 0)
        reuse.append(accepts[2] - last_start)
    dut._log.info("third row accepted %s cycles after the first row's last output starts", reuse)


@pytest.mark.unit
def test_kl_cnp_store_reuse():
    kl_sim.run_cocotb(
        toplevel="kl_cnp",
        sources=SOURCES,
        test_module="test_review_store_reuse",
        test_dir=HERE,
        build_dir=BUILD / "store_reuse",
        seed=7,
        parameters={"Lead": LEAD},
        extra_env={"KL_CNP_LEAD": LEAD},
    )
