# Clearing CPL_CTRL.ENABLE while flushed descriptors complete back to back
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

from klmodel import job
from test_kl_jobq import BUILD, CLK_NS, SOURCES, Env, cycle_now
import kl_sim

HERE = Path(__file__).resolve().parent
RING = 2
ROUNDS = 24


async def watch_takes(env, seen):
    """Every cycle, whether ENABLE reads 1 and whether the completion writer takes a record."""
    dut = env.dut
    take = dut.u_jobq.u_cpl.take_valid
    before = (None, 0)
    while True:
        await FallingEdge(dut.clk)
        enabled = int(dut.cpl_enable.value)
        taken = int(take.value)
        if taken and not enabled:
            env.fail("record taken while CPL_CTRL.ENABLE reads 0")
        if taken and enabled:
            seen["takes"] += 1
        if before == (1, 1) and not enabled:
            seen["write_cycle"] += 1
        before = (enabled, taken)


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def cpl_enable_cleared(dut):
    """From the cycle after the write that clears ENABLE, no record is taken, and every
    record waiting then is written once ENABLE is set again."""
    env = Env(dut, seed=53, latency=20)
    env.ready_chance = 1.0
    env.cpl_latency = 2
    await env.start()
    await env.setup_rings(ring_size=6, cpl_size=8, enable=(0, 1, 3))
    seen = dict(takes=0, write_cycle=0)
    cocotb.start_soon(watch_takes(env, seen))

    # The register reads 0 from the cycle after its write, so a take in the write cycle
    # itself is allowed and counted separately as the boundary case.
    all_tags = []
    flushed = {}
    for round_number in range(ROUNDS):
        descs = [env.descriptor(op=job.ENCODE) for _ in range(10)]
        all_tags += [d.tag for d in descs]
        await env.post(RING, descs)
        await env.lite.write(job.FLUSH, 1 << RING)
        await ClockCycles(dut.clk, 20 + round_number)
        await env.lite.write(job.CPL_CTRL, 0)
        held = cycle_now()
        await ClockCycles(dut.clk, 200)
        head = await env.lite.read(job.CPL_HEAD)
        await ClockCycles(dut.clk, 200)
        assert await env.lite.read(job.CPL_HEAD) == head, f"round {round_number}: CPL_HEAD moved while disabled"
        assert len(env.record_order) < len(all_tags), f"round {round_number}: nothing waited from cycle {held}"

        await env.lite.write(job.CPL_CTRL, 1)
        await env.wait_records(len(all_tags))
        for desc in descs:
            flushed[desc.tag] = dict(status=job.FLUSHED, combined=0, iterations=0, weight=0)
        env.check_once(all_tags, flushed)

    dut._log.info("records taken %d, of which %d in the cycle of a write that cleared ENABLE", seen["takes"],
                  seen["write_cycle"])
    env.assert_clean()
    assert seen["takes"] >= len(all_tags)


@pytest.mark.unit
def test_kl_jobq_cpl_enable():
    kl_sim.run_cocotb(
        toplevel="tb_kl_jobq",
        sources=SOURCES,
        test_module="test_cpl_enable",
        test_dir=HERE,
        build_dir=BUILD / "cpl_enable",
        seed=47,
        random_module="tb_kl_jobq",
        timeout_s=1200,
    )
    log = BUILD / "cpl_enable" / kl_sim._sim_name(None) / "sim.log"
    errors = [line for line in log.read_text(errors="replace").splitlines()
              if line.lstrip().startswith(("ERROR", "%Error"))]
    assert not errors, "\n".join(errors[:10])
