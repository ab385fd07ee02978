"""Short decode runs on the top-level testbench, sized for the synthesized netlist."""

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import pyuvm  # noqa: E402
from top_tests import TIMEOUT_US, KlBaseTest  # noqa: E402

FRAMES = int(os.environ.get("KL_GATE_FRAMES", "1"))
CODES = os.environ["KL_GATE_CODES"].split()
EBN0_DB = float(os.environ.get("KL_GATE_EBN0", "5.0"))
ITER_LIMIT = int(os.environ.get("KL_GATE_ITER_LIMIT", "8"))


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class GateDecodeTest(KlBaseTest):
    """Noisy frames of each code on ring 0, checked against the model as in the RTL runs."""

    # The netlist simulates one or two cycles a second, so only ring 0 is set up, the
    # register port sees no back-pressure and completions are polled more often.
    drain_cycles = 40
    backpressure = 0.0
    code_names = tuple(CODES)

    async def configure(self):
        await super().configure(rings=range(1))

    async def body(self):
        items = [
            self.noisy_decode(code, EBN0_DB, rv=number % 4, slot=len(CODES) * number + index, iter_limit=ITER_LIMIT)
            for number in range(FRAMES)
            for index, code in enumerate(CODES)
        ]
        await self.post(0, items)
