"""Short decode runs on the top-level testbench, sized for the synthesized netlist."""

import dataclasses
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import cocotb  # noqa: E402
import pyuvm  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402
from env import GUARD_BYTES  # noqa: E402
from klmodel import job  # noqa: E402
from replay_files import INPUTS, MAX_CYCLES, trace_line, write_record  # noqa: E402
from qam_tests import QamBaseTest  # noqa: E402
from top_tests import TIMEOUT_US  # noqa: E402

FRAMES = int(os.environ.get("KL_GATE_FRAMES", "1"))
CODES = os.environ["KL_GATE_CODES"].split()
EBN0_DB = float(os.environ.get("KL_GATE_EBN0", "5.0"))
ITER_LIMIT = int(os.environ.get("KL_GATE_ITER_LIMIT", "8"))

# A code named costs:NAME is decoded from 64-QAM symbol costs (OP 2) at the QAM tests' top Es/N0 point
COST_PREFIX = "costs:"
ESN0_POINT = 3

# With a folder given, the run also writes the trace of its inputs and the model's results
# there, for a replay on the synthesized netlist without cocotb
RECORD_DIR = os.environ.get("KL_GATE_RECORD")


async def record_inputs(dut, lines):
    """Appends one trace line per cycle, sampled at the falling edge of clk.

    Every driver of the testbench changes the inputs just after a rising edge, so the value at
    the falling edge is the one the next rising edge sees.
    """
    handles = [getattr(dut, name) for name, _ in INPUTS]
    while True:
        await FallingEdge(dut.clk)
        lines.append(trace_line([str(handle.value) for handle in handles]))


def expected_results(test):
    """The model's result of every job the scoreboard expects, with where the block must write it."""
    jobs = []
    for group, alternatives in test.env.scoreboard.groups:
        assert len(alternatives) == 1, "a job group with several allowed orders cannot be replayed"
        for item, result in zip(group, alternatives[0]):
            desc = item.submission.descriptor
            record = dataclasses.asdict(result.record.without_phase())
            del record["phase"]
            output = None
            if result.output is not None:
                address, data = result.output
                assert address == desc.out_addr
                output = data.hex()
            jobs.append({
                "record": record,
                "out_addr": desc.out_addr,
                "out_length": item.out_length,
                "guard_bytes": GUARD_BYTES,
                "output": output,
                "write_error": result.record.status == job.WRITE_ERR,
            })
    software = test.env.software
    return {"cpl_base": software.cpl_base, "cpl_size_log2": software.cpl_size_log2, "jobs": jobs}


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class GateDecodeTest(QamBaseTest):
    """Noisy frames of each code on ring 0, checked against the model as in the RTL runs."""

    # The recording is replayed on the netlist, so only ring 0 is set up, the register port
    # sees no back-pressure and completions are polled more often, to keep the trace short.
    drain_cycles = 40
    backpressure = 0.0

    def pick_codes(self):
        return tuple(dict.fromkeys(name.removeprefix(COST_PREFIX) for name in CODES))

    async def run_phase(self):
        self.raise_objection()
        try:
            lines = []
            if RECORD_DIR:
                recorder = cocotb.start_soon(record_inputs(self.env.dut, lines))
            await super().run_phase()
            if RECORD_DIR:
                recorder.cancel()
                assert len(lines) <= MAX_CYCLES, f"{len(lines)} cycles recorded, the replay holds {MAX_CYCLES}"
                write_record(RECORD_DIR, lines, expected_results(self))
                self.logger.info(f"recorded {len(lines)} cycles in {RECORD_DIR}")
        except Exception as failure:
            self.failure = self.failure or failure
            self.logger.error(f"recording failed: {failure!r}")
        finally:
            self.drop_objection()

    async def configure(self):
        await super().configure(rings=range(1))

    async def body(self):
        items = []
        for number in range(FRAMES):
            for index, code in enumerate(CODES):
                if code.startswith(COST_PREFIX):
                    items.append(self.noisy(code.removeprefix(COST_PREFIX), ESN0_POINT, rv=number % 4,
                                            slot=0, iter_limit=ITER_LIMIT))
                else:
                    items.append(self.noisy_decode(code, EBN0_DB, rv=number % 4, slot=len(CODES) * number + index,
                                                   iter_limit=ITER_LIMIT))
        await self.post(0, items)
