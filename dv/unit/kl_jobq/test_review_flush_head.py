# FLUSH written right behind a RING_HEAD write, with no idle cycle between the two register writes
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

from klmodel import job
from test_kl_jobq import BUILD, CLK_NS, SOURCES, Env, cycle_now
import kl_sim

HERE = Path(__file__).resolve().parent
RING = 1


async def write_pair(env, writes, gap):
    """Two register writes, the second offered gap cycles after the first is taken.
    Returns the cycle in which each write's AW and W were both taken."""
    dut = env.dut
    taken = []
    answers = []

    async def count_answers():
        while True:
            await FallingEdge(dut.clk)
            if dut.s_axil_bvalid.value == 1:
                answers.append(cycle_now())

    async with env.lite.lock:
        await FallingEdge(dut.clk)
        dut.s_axil_bready.value = 1
        counter = cocotb.start_soon(count_answers())
        for number, (addr, data) in enumerate(writes):
            if number:
                for _ in range(gap):
                    await FallingEdge(dut.clk)
            dut.s_axil_awaddr.value = addr
            dut.s_axil_wdata.value = data
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
            pending = {"aw", "w"}
            last = None
            while pending:
                fired = set()
                if "aw" in pending and dut.s_axil_awready.value == 1:
                    fired.add("aw")
                if "w" in pending and dut.s_axil_wready.value == 1:
                    fired.add("w")
                if fired:
                    last = cycle_now()
                await FallingEdge(dut.clk)
                if "aw" in fired:
                    dut.s_axil_awvalid.value = 0
                if "w" in fired:
                    dut.s_axil_wvalid.value = 0
                pending -= fired
            taken.append(last)

        # both write responses
        for _ in range(100):
            if len(answers) >= 2:
                break
            await FallingEdge(dut.clk)
        counter.cancel()
        dut.s_axil_bready.value = 0
    assert len(answers) == 2, f"write responses at {answers}, writes taken at {taken}"
    return taken


@cocotb.test(timeout_time=120_000 * CLK_NS, timeout_unit="ns")
async def flush_behind_head(dut):
    """Descriptors between RING_TAIL and RING_HEAD when FLUSH is written complete
    FLUSHED unless their read was issued before the FLUSH write."""
    env = Env(dut, seed=37, latency=200)
    env.ready_chance = 1.0
    await env.start()
    await env.setup_rings(ring_size=5)
    all_tags = []
    flushed = {}
    for gap in (0, 0, 1, 2, 3, 5):
        descs = [env.descriptor(op=job.ENCODE) for _ in range(6)]
        all_tags += [d.tag for d in descs]
        for desc in descs:
            env.place(RING, desc)
        head = env.ring_head[RING]
        start = len(env.desc_reads)
        head_at, flush_at = await write_pair(
            env, [(job.RING_HEAD + RING * job.RING_STRIDE, head), (job.FLUSH, 1 << RING)], gap)
        await env.wait_records(len(all_tags))
        await ClockCycles(dut.clk, 100)

        read_at = {}
        for cycle, addr in env.desc_reads[start:]:
            read_at.setdefault(addr, cycle)
        outcome = []
        for desc in descs:
            ring, index, _ = env.posted[desc.tag]
            record = env.record_of(desc.tag)
            assert record is not None, f"tag {desc.tag} has no single record"
            read = read_at.get(env.desc_addr(ring, index))
            if record.status == job.FLUSHED:
                flushed[desc.tag] = dict(status=job.FLUSHED, combined=0, iterations=0, weight=0)
                outcome.append("F")
            else:
                outcome.append("R")
                if read is None or read > flush_at:
                    env.fail(f"gap {gap}: tag {desc.tag} ran (read at {read}), RING_HEAD taken at {head_at}, "
                             f"FLUSH taken at {flush_at}")
        dut._log.info("gap %d: RING_HEAD taken at %d, FLUSH at %d, first read %s, outcomes %s", gap, head_at,
                      flush_at, min(read_at.values()) if read_at else None, "".join(outcome))
        env.check_once(all_tags, flushed)
    env.assert_clean()


@pytest.mark.unit
def test_kl_jobq_flush_behind_head():
    kl_sim.run_cocotb(
        toplevel="tb_kl_jobq",
        sources=SOURCES,
        test_module="test_review_flush_head",
        test_dir=HERE,
        build_dir=BUILD / "flush_behind_head",
        seed=41,
        random_module="tb_kl_jobq",
        timeout_s=1200,
    )
