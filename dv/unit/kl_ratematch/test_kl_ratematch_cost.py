# Testbench of kl_ratematch's symbol-cost loads, with a stand-in for kl_layer's cost port
import random
from collections import deque

import cocotb
import numpy as np
import pytest
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge

import test_kl_ratematch as base
from klmodel import ratematch

CLK_NS = base.CLK_NS
GF_SIZE = 64
COST_LIMIT = 255
MAX_COST_E = 1536
COST_WR = base.Fields(("ctx", 2), ("col", 5), ("word", 2), ("lane", 4), ("cost", 8 * GF_SIZE))


def now():
    return int(get_sim_time("ns")) // CLK_NS


def cost_codes():
    """The bit-load code set, then punctured and shortened variants whose RVs all start on a symbol.

    Their RVs start on the last information symbol of the buffer, on its first parity symbol
    and on its last symbol, where the first step jumps past the shortened symbols or wraps.
    """
    table = base.code_set()
    table.append(base.variant("n192_r12", 1, 2, (6, 300, 552, 1128)))
    table.append(base.variant("n288_r23", 0, 24, (0, 402, 792, 1578)))
    table.append(base.variant("n384_r56", 5, 7, (6, 600, 1848, 2226)))
    return table


# codes whose four RVs are all aligned: n192_r12, n384_r13, n384_r56 and the three variants
COST_CODES = [0, 2, 3, 6, 7, 8]


def reference_costs(code, rv, data):
    """Intrinsic costs of every codeword symbol, written from the interface rules."""
    received = np.frombuffer(data, dtype=np.uint8).reshape(-1, GF_SIZE).astype(np.int64)
    info_end = (code.nb - code.mb) * code.z
    length = code.n - code.punct - code.shorten
    costs = np.zeros((code.n, GF_SIZE), dtype=np.int64)
    m = code.k0[rv] // 6
    for row in received:
        if m < info_end - code.punct - code.shorten:
            symbol = code.punct + m
        else:
            symbol = code.punct + code.shorten + m
        costs[symbol] = np.minimum(costs[symbol] + row, COST_LIMIT)
        m = (m + 1) % length
    return costs


class CostBench(base.Bench):
    """The bit-load bench with a cost port that keeps kl_layer's first-write and add rule."""

    def __init__(self, dut, rng, table):
        super().__init__(dut, rng, table)
        self.cost_stall = 0.3
        self.latency = (1, 4)
        self.contexts = [dict() for _ in range(3)]
        self.in_flight = deque()
        self.cost_writes = 0
        self.accepted = {}
        self.hold_responses = False

    async def start(self):
        await super().start()
        cocotb.start_soon(self.cost_port())

    # Load times are taken from the simulation time, because the cycle count of the base
    # bench moves in a coroutine whose order against the others is not fixed.
    async def send_load(self, **fields):
        await super().send_load(**fields)
        self.accepted[fields["job"]] = now() - 1

    async def take_responses(self):
        dut = self.dut
        waiting = None
        while True:
            await FallingEdge(dut.clk)
            valid = int(dut.load_rsp_valid.value)
            value = int(dut.load_rsp.value) if valid else None
            if waiting is not None:
                self.check(valid and value == waiting, f"cycle {self.cycle}: load response changed before it was taken")
            ready = int(self.rng.random() >= self.stall and not self.hold_responses)
            dut.load_rsp_ready.value = ready
            waiting = value if valid and not ready else None
            if ready and valid:
                rsp = base.LOAD_RSP.unpack(int(dut.load_rsp.value))
                rsp["starts"] = self.take_starts(rsp["ctx"])
                # a cost response can come while a bit load into another context still writes
                writes = [write for write in self.ctx_writes if write[0] == rsp["ctx"]]
                self.ctx_writes = [write for write in self.ctx_writes if write[0] != rsp["ctx"]]
                self.responses.append((rsp, writes, now()))

    async def cost_port(self):
        dut = self.dut
        dut.cost_wr_idle.value = 1
        while True:
            await FallingEdge(dut.clk)
            while self.in_flight and self.in_flight[0][0] <= self.cycle:
                _, ctx, vn, cost = self.in_flight.popleft()
                stored = self.contexts[ctx]
                stored[vn] = np.minimum(stored[vn] + cost, COST_LIMIT) if vn in stored else cost

            start = base.CTX_START.unpack(int(dut.ctx_start.value))
            if start["valid"] and start["costs"]:
                self.check(all(item[1] != start["ctx"] for item in self.in_flight),
                           f"cycle {self.cycle}: context {start['ctx']} started with cost writes still landing")
                self.contexts[start["ctx"]] = {}

            ready = int(self.rng.random() >= self.cost_stall)
            dut.cost_wr_ready.value = ready
            if ready and int(dut.cost_wr_valid.value):
                fields = COST_WR.unpack(int(dut.cost_wr.value))
                ctx = fields["ctx"]
                self.check(any(item[0] == ctx and item[1] for item in self.starts),
                           f"cycle {self.cycle}: cost write to context {ctx} before its context start")
                vn = (fields["col"], 16 * fields["word"] + fields["lane"])
                cost = np.frombuffer(fields["cost"].to_bytes(GF_SIZE, "little"), dtype=np.uint8).astype(np.int64)
                land = self.cycle + self.rng.randint(*self.latency)
                if self.in_flight:
                    land = max(land, self.in_flight[-1][0])
                self.in_flight.append((land, ctx, vn, cost))
                self.cost_writes += 1
            dut.cost_wr_idle.value = int(not self.in_flight)

    def context_costs(self, code, ctx):
        costs = np.zeros((code.n, GF_SIZE), dtype=np.int64)
        for (col, index), cost in self.contexts[ctx].items():
            self.check(col < code.nb and index < code.z, f"context {ctx}: write to column {col} index {index}")
            if col < code.nb and index < code.z:
                costs[col * code.z + index] = cost
        return costs

    def cost_memory(self, address, symbols, low=0, high=255):
        data = bytes(self.rng.randrange(low, high + 1) for _ in range(GF_SIZE * symbols))
        self.memory[address] = data
        return data

    def check_cost(self, job, rsp, status):
        code = self.table[job["code"]]
        where = f"cost job {job['job']} ({code.name} rv {job['rv']} E {job['e_bits']})"
        self.check(rsp["job"] == job["job"], f"{where}: response for job {rsp['job']}")
        self.check(rsp["ctx"] == job["ctx"], f"{where}: response for context {rsp['ctx']}")
        self.check(rsp["status"] == status, f"{where}: status {rsp['status']}, expected {status}")
        self.check(rsp["combined"] == 0 and rsp["added"] == 0, f"{where}: combined {rsp['combined']}, "
                                                               f"added {rsp['added']}")
        kinds = [costs for _, costs, _ in rsp["starts"]]
        self.check(kinds == [1], f"{where}: context starts of kind {kinds}, expected one cost start")
        self.check(all(item[1] != job["ctx"] for item in self.in_flight),
                   f"{where}: response with cost writes still landing")
        if status != base.ST_OK:
            return
        data = self.memory[job["in_addr"]]
        expected = reference_costs(code, job["rv"], data)
        if hasattr(ratematch, "rx_costs"):
            model = ratematch.rx_costs(code, job["rv"], data)
            self.check(np.array_equal(model, expected), f"{where}: the model's rx_costs differs from the reference")
        seen = self.context_costs(code, job["ctx"])
        if not np.array_equal(seen, expected):
            symbol = int(np.flatnonzero((seen != expected).any(axis=1))[0])
            label = int(np.flatnonzero(seen[symbol] != expected[symbol])[0])
            self.check(False, f"{where}: symbol {symbol} label {label} has cost {seen[symbol][label]}, "
                              f"expected {expected[symbol][label]}")


def cost_job(bench, number, code_index, rv, ctx, symbols, **cost_range):
    address = 0x4000_0000 + 0x20000 * number + bench.rng.randrange(64)
    bench.cost_memory(address, symbols, **cost_range)
    return {"job": number % 8, "code": code_index, "rv": rv, "slot": bench.rng.randrange(32), "combine": 0,
            "costs": 1, "ctx": ctx, "in_addr": address, "e_bits": symbols}


def symbol_length(code):
    return code.n - code.punct - code.shorten


async def cost_load(bench, job, status=base.ST_OK):
    await bench.send_load(**job)
    rsp, writes, _ = await bench.response(limit=60000)
    bench.check(not writes, f"cost job {job['job']}: {len(writes)} LLR context writes")
    bench.check_cost(job, rsp, status)
    return rsp


@cocotb.test(timeout_time=4_000_000 * CLK_NS, timeout_unit="ns")
async def cost_codes_and_lengths(dut):
    """Every aligned RV of six codes, E below, at and above L_sym, with random back-pressure."""
    rng = random.Random(base.seed() + 20)
    table = cost_codes()
    bench = CostBench(dut, rng, table)
    await bench.start()
    number = 0
    for code_index in COST_CODES:
        code = table[code_index]
        length = symbol_length(code)
        lengths = [rng.randrange(1, length), length, rng.randrange(length + 1, 3 * length), 1]
        for rv in range(4):
            job = cost_job(bench, number, code_index, rv, number % 3, lengths[rv])
            await cost_load(bench, job)
            number += 1
    bench.report()


@cocotb.test(timeout_time=4_000_000 * CLK_NS, timeout_unit="ns")
async def cost_long_jobs(dut):
    """E of 1,023, 1,024 and 1,536 symbols (65,472 to 98,304 bytes), with repeats that saturate."""
    rng = random.Random(base.seed() + 21)
    table = cost_codes()
    bench = CostBench(dut, rng, table)
    bench.stall = 0.05
    bench.cost_stall = 0.1
    await bench.start()
    plan = [(0, 1, 1023, 0, 255), (6, 2, 1024, 100, 255), (8, 3, MAX_COST_E, 0, 255), (2, 0, MAX_COST_E, 200, 255)]
    for number, (code_index, rv, symbols, low, high) in enumerate(plan):
        job = cost_job(bench, number, code_index, rv, number % 3, symbols, low=low, high=high)
        await cost_load(bench, job)
    costs = bench.context_costs(table[2], 0)
    bench.check(costs.max() == COST_LIMIT, "the saturation case never reached 255")
    bench.report()


@cocotb.test(timeout_time=2_000_000 * CLK_NS, timeout_unit="ns")
async def cost_errors(dut):
    """A read error or an abort in mid-fetch ends the cost load, and the next one is whole."""
    rng = random.Random(base.seed() + 22)
    table = cost_codes()
    bench = CostBench(dut, rng, table)
    bench.dma_latency = 100
    await bench.start()

    async def pulse(job_id):
        dut.abort.value = (1 << base.JOB_BITS) | job_id
        await FallingEdge(dut.clk)
        dut.abort.value = 0

    await cost_load(bench, cost_job(bench, 0, 6, 1, 0, 150))

    job = cost_job(bench, 1, 6, 2, 1, 300)
    bench.read_errors[job["in_addr"]] = 37
    await cost_load(bench, job, base.ST_READ_ERR)

    job = cost_job(bench, 2, 7, 0, 2, 300)
    bench.read_errors[job["in_addr"]] = 0
    await cost_load(bench, job, base.ST_READ_ERR)

    # abort during the fetch, with the DMA ending the stream
    job = cost_job(bench, 3, 8, 3, 0, 400)
    writes_before = bench.cost_writes
    await bench.send_load(**job)
    for _ in range(400):
        await FallingEdge(dut.clk)
    bench.check(bench.cost_writes > writes_before, "the abort came before any cost write")
    bench.aborted.add(job["job"])
    await pulse(job["job"])
    rsp, _, _ = await bench.response(limit=60000)
    bench.check_cost(job, rsp, base.ST_ABORTED)

    # abort before the DMA took the request: the whole stream still arrives
    job = cost_job(bench, 4, 3, 1, 1, 200)
    dut.llr_rd_req_ready.value = 0
    bench.stall = 1.0
    await bench.send_load(**job)
    await pulse(job["job"])
    bench.stall = 0.2
    rsp, _, _ = await bench.response(limit=60000)
    bench.check_cost(job, rsp, base.ST_ABORTED)

    await cost_load(bench, cost_job(bench, 5, 3, 2, 2, 500))
    bench.report()


def check_bit(bench, job, rsp, writes):
    code = bench.table[job["code"]]
    added = int(bool(job["combine"] and bench.harq.valid[job["slot"]]))
    bench.harq.store(job["slot"], ratematch.rx(code, job["rv"], bench.memory[job["in_addr"]]), job["combine"])
    bench.check_job(job, rsp, writes, base.ST_OK, 1, added)


@cocotb.test(timeout_time=4_000_000 * CLK_NS, timeout_unit="ns")
async def cost_and_bit_loads(dut):
    """Cost and bit loads queued back to back, and each bit load takes the cycles it takes alone."""
    rng = random.Random(base.seed() + 23)
    table = cost_codes()
    bench = CostBench(dut, rng, table)
    bench.stall = 0.0
    bench.cost_stall = 0.0
    bench.dma_latency = 200
    await bench.start()

    bit_jobs = [base.make_job(bench, 10 + number, 2, number % 4, 8 + number, 0, 0, 1152) for number in range(3)]
    # alone, one after the other, after a first load that waits for the slot clear
    alone = []
    for job in [dict(bit_jobs[0], job=1)] + bit_jobs:
        await bench.send_load(**job)
        rsp, writes, cycle = await bench.response(limit=60000)
        check_bit(bench, job, rsp, writes)
        alone.append(cycle - bench.accepted[job["job"]])
    alone = alone[1:]

    # again behind cost loads, one in each pair of loads
    plan = []
    for number, job in enumerate(bit_jobs):
        plan.append(cost_job(bench, 16 + number, COST_CODES[number], number, 1 + number % 2, 96 + 50 * number))
        again = dict(job, job=5 + number)
        again["in_addr"] = job["in_addr"] + 0x100000
        bench.memory[again["in_addr"]] = bench.memory[job["in_addr"]]
        plan.append(again)
    plan.append(cost_job(bench, 27, 7, 3, 1, 250))

    async def feed():
        for job in plan:
            await bench.send_load(**job)

    cocotb.start_soon(feed())
    behind = []
    for _ in plan:
        rsp, writes, cycle = await bench.response(limit=60000)
        job = next(job for job in plan if job["job"] == rsp["job"])
        if job.get("costs"):
            bench.check(not writes, f"cost job {job['job']}: {len(writes)} LLR context writes")
            bench.check_cost(job, rsp, base.ST_OK)
            continue
        check_bit(bench, job, rsp, writes)
        behind.append(cycle - bench.accepted[job["job"]])
    dut._log.info("bit load cycles alone %s, behind cost loads %s", alone, behind)
    bench.check(behind == alone, f"bit loads took {behind} cycles behind cost loads, {alone} alone")
    bench.report()


@cocotb.test(timeout_time=2_000_000 * CLK_NS, timeout_unit="ns")
async def cost_and_bit_responses(dut):
    """Short cost loads finish while a bit load still commits, so both responses wait at once."""
    rng = random.Random(base.seed() + 24)
    table = cost_codes()
    bench = CostBench(dut, rng, table)
    bench.dma_latency = 3
    bench.stall = 0.5
    await bench.start()
    plan = []
    for number in range(4):
        plan.append(base.make_job(bench, number, 3, number, 12 + number, 0, 0, 9216))
        plan.append(cost_job(bench, 4 + number, COST_CODES[number], number, 1 + number % 2, 1 + number))

    async def feed():
        for job in plan:
            await bench.send_load(**job)

    # the first pair's responses are held until both wait, the cost one shown first
    bench.hold_responses = True
    cocotb.start_soon(feed())
    for _ in range(3000):
        await FallingEdge(dut.clk)
        if int(dut.u_softbuf.load_rsp_valid.value):
            break
    bench.check(int(dut.u_cost.load_rsp_valid.value), "no cost response waited beside the bit response")
    for _ in range(5):
        await FallingEdge(dut.clk)
    bench.hold_responses = False
    order = []
    for _ in plan:
        rsp, writes, _ = await bench.response(limit=60000)
        job = next(job for job in plan if job["job"] == rsp["job"])
        order.append(rsp["job"])
        if job.get("costs"):
            bench.check(not writes, f"cost job {job['job']}: {len(writes)} LLR context writes")
            bench.check_cost(job, rsp, base.ST_OK)
        else:
            check_bit(bench, job, rsp, writes)
    dut._log.info("response order %s", order)
    bench.check(order != [job["job"] for job in plan], "every cost response came after the bit load before it")
    bench.report()


def run(name, sim=None, testcase=None):
    base.kl_sim.run_cocotb(
        toplevel="kl_ratematch",
        sources=base.SOURCES,
        test_module="test_kl_ratematch_cost",
        test_dir=base.HERE,
        build_dir=base.BUILD.parent / "kl_ratematch_cost" / name,
        seed=25,
        sim=sim,
        testcase=testcase,
        timeout_s=3000,
    )


@pytest.mark.unit
def test_kl_ratematch_cost():
    run("default")


@pytest.mark.unit
def test_kl_ratematch_cost_verilator():
    run("verilator", sim="verilator")
