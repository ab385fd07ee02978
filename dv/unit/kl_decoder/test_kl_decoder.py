# Testbench of kl_decoder: frames decoded bit for bit against the model, two at a time
import os
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import kl_sim
from klmodel import channel, code as codes_lib, decoder, encoder
from unit.kl_structs import CODE, pack_code, pack_table

CLK_NS = 10
LANES = 16
CONTEXTS = 3
CODE_SLOTS = 16
MAX_MB = 12
JOBS = 8
ST_OK = 0
ST_DECODE_FAIL = 1
ST_ABORTED = 7

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build" / "dv")) / "kl_decoder"
SOURCES = ["rtl/kl_decoder.f"]

# packed layouts, most significant field first
ENTRY_REQ_FIELDS = [("code", 4), ("index", 7)]
ENTRY_FIELDS = [
    ("row", 4), ("col", 5), ("shift", 6), ("coef", 6), ("half", 2), ("three", 1), ("other_lo", 4), ("other_hi", 4),
]
CTX_WR_FIELDS = [("ctx", 2), ("col", 5), ("word", 2), ("llr", LANES * 6 * 8)]
DEC_REQ_FIELDS = [("job", 3), ("code", 4), ("ctx", 2), ("iter_limit", 5), ("offset", 8), ("out_addr", 64)]
ABORT_FIELDS = [("valid", 1), ("job", 3)]
CTX_FREE_FIELDS = [("valid", 1), ("ctx", 2)]
UNLOAD_FIELDS = [
    ("job", 3), ("out_addr", 64), ("info_syms", 9), ("write", 1), ("status", 4), ("iters", 5), ("weight", 10),
]
BEAT_FIELDS = [("sym", LANES * 6), ("last", 1)]


def width(fields):
    return sum(bits for _, bits in fields)


def pack(fields, values):
    word = 0
    for name, bits in fields:
        word = (word << bits) | (int(values.get(name, 0)) & ((1 << bits) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, bits in reversed(fields):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


def pack_array(items, bits):
    word = 0
    for index, item in enumerate(items):
        word |= (int(item) & ((1 << bits) - 1)) << (index * bits)
    return word


def entry_links(code):
    """Half and other block rows of every entry, as the commit works them out: the halves
    follow the column's rows upwards, and the other rows are listed lower first."""
    rows = {}
    for row, col, _, _ in code.entries:
        rows.setdefault(col, []).append(row)
    links = []
    for row, col, _, _ in code.entries:
        column = sorted(rows[col])
        others = [other for other in column if other != row]
        links.append({"half": column.index(row), "three": int(len(column) == 3),
                      "other_lo": others[0], "other_hi": others[-1]})
    return links


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


# frames
def codeword_llrs(code, frames, ebn0_db, rng, gain=1):
    """Soft LLRs of random codewords over AWGN, as one transmission, optionally scaled."""
    info = rng.integers(0, 64, size=(frames, code.info_symbols))
    words = np.array([encoder.encode(code, row) for row in info])
    rate = channel.rate(code)
    soft = channel.plain_soft(code, channel.quantize(channel.transmit(words, ebn0_db, rate, rng)))
    return np.clip(soft * gain, -127, 127)


def noise_llrs(code, frames, rng):
    soft = rng.integers(-127, 128, size=(frames, code.n, 6))
    soft[:, code.punctured_mask()] = 0
    return soft


def clean_llrs(code, rng):
    info = rng.integers(0, 64, size=code.info_symbols)
    bits = channel.symbol_bits(encoder.encode(code, info))
    return channel.plain_soft(code, np.where(bits == 0, 60, -60))


class Job:
    def __init__(self, code_index, code, llr, iter_limit, offset):
        self.code_index = code_index
        self.code = code
        self.llr = np.asarray(llr, dtype=np.int64)
        self.iter_limit = iter_limit
        self.offset = offset
        self.job_id = None
        self.out_addr = None
        self.ctx = None
        self.expected = None
        self.result = None
        self.accepted_at = None
        self.done_at = None


def model_results(jobs):
    for job in jobs:
        decisions, iterations, weight = decoder.decode(job.code, job.llr[None], job.iter_limit, job.offset)
        job.expected = {
            "info": decisions[0][: job.code.info_symbols].tolist(),
            "iters": int(iterations[0]),
            "weight": int(weight[0]),
            "status": ST_OK if weight[0] == 0 else ST_DECODE_FAIL,
        }


class DecoderEnv:
    """Code table, context writer and unload sink around the decoder core."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.table = {}
        self.links = {}
        self.free_ctx = list(range(CONTEXTS))
        self.running = {}
        self.finished = []
        self.errors = []
        self.pending_writes = []
        self.submit_queue = []
        self.data_ready_rate = 1.0
        self.req_ready_rate = 1.0
        self.entry_ready_rate = 0.8
        self.abort_job = None
        self.active = {}
        self.data_owner = []
        self.most_running = 0

    async def start(self, codes):
        dut = self.dut
        for handle, fields in (
            (dut.codes, None), (dut.entry_req, ENTRY_REQ_FIELDS), (dut.entry_rsp, ENTRY_FIELDS),
            (dut.ctx_wr, CTX_WR_FIELDS), (dut.dec_req, DEC_REQ_FIELDS), (dut.abort, ABORT_FIELDS),
            (dut.ctx_free, CTX_FREE_FIELDS), (dut.unload_req, UNLOAD_FIELDS), (dut.unload_data, BEAT_FIELDS),
        ):
            expected = CODE_SLOTS * CODE.width if fields is None else width(fields)
            assert len(handle) == expected, f"{handle._name} is {len(handle)} bits, the testbench expects {expected}"

        words = [0] * CODE_SLOTS
        for index, code in codes.items():
            self.table[index] = code
            self.links[index] = entry_links(code)
            words[index] = pack_code(code)
        dut.codes.value = pack_table(words)
        dut.rst_n.value = 1
        for name in ("entry_req_ready", "entry_rsp_valid", "ctx_wr_valid", "dec_req_valid", "unload_req_ready",
                     "unload_data_ready", "cost_wr_valid"):
            getattr(dut, name).value = 0
        dut.entry_rsp.value = 0
        dut.ctx_wr.value = 0
        dut.ctx_start.value = 0
        dut.cost_wr.value = 0
        dut.dec_req.value = 0
        dut.abort.value = 0
        dut.clk.value = 0

        # reset edge before the first clock edge, as registers start at random values
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.cycle_loop())

    async def cycle_loop(self):
        """Everything is sampled and driven at the falling edge, between two rising edges."""
        dut = self.dut
        responses = []
        submit = None
        beats = []
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1

            # code table entries, in order, two to four cycles after the request
            rsp = [item for item in responses if item[0] == self.cycle]
            responses = [item for item in responses if item[0] != self.cycle]
            if rsp:
                _, code_index, index = rsp[0]
                row, col, shift, coef = self.table[code_index].entries[index]
                link = self.links[code_index][index]
                dut.entry_rsp.value = pack(ENTRY_FIELDS, {"row": row, "col": col, "shift": shift, "coef": coef, **link})
                dut.entry_rsp_valid.value = 1
            else:
                dut.entry_rsp_valid.value = 0
            ready = self.rng.random() < self.entry_ready_rate
            dut.entry_req_ready.value = int(ready)
            if ready and int(dut.entry_req_valid.value):
                req = unpack(ENTRY_REQ_FIELDS, int(dut.entry_req.value))
                last = max([item[0] for item in responses], default=self.cycle)
                due = max(last + 1, self.cycle + self.rng.randint(2, 4))
                responses.append((due, req["code"], req["index"]))

            # context writes, at most one per cycle
            if self.pending_writes:
                dut.ctx_wr.value = self.pending_writes.pop(0)
                dut.ctx_wr_valid.value = 1
            else:
                dut.ctx_wr_valid.value = 0

            # freed contexts
            free = unpack(CTX_FREE_FIELDS, int(dut.ctx_free.value))
            if free["valid"]:
                if free["ctx"] in self.free_ctx:
                    self.errors.append(f"context {free['ctx']} freed twice")
                else:
                    self.free_ctx.append(free["ctx"])

            # decode requests, taken at the next rising edge when ready is high now
            if submit is None and self.submit_queue:
                submit = self.submit_queue.pop(0)
                dut.dec_req.value = pack(
                    DEC_REQ_FIELDS,
                    {"job": submit.job_id, "code": submit.code_index, "ctx": submit.ctx,
                     "iter_limit": submit.iter_limit, "offset": submit.offset, "out_addr": submit.out_addr},
                )
            dut.dec_req_valid.value = int(submit is not None)
            if submit is not None and int(dut.dec_req_ready.value):
                submit.accepted_at = self.cycle
                self.running[submit.job_id] = submit
                self.most_running = max(self.most_running, len(self.running))
                submit = None

            # aborts
            if self.abort_job is not None:
                dut.abort.value = pack(ABORT_FIELDS, {"valid": 1, "job": self.abort_job})
                self.abort_job = None
            else:
                dut.abort.value = 0

            # unload requests and data
            req_ready = self.rng.random() < self.req_ready_rate
            dut.unload_req_ready.value = int(req_ready)
            if req_ready and int(dut.unload_req_valid.value):
                self.take_unload(unpack(UNLOAD_FIELDS, int(dut.unload_req.value)))
            data_ready = self.rng.random() < self.data_ready_rate
            dut.unload_data_ready.value = int(data_ready)
            if data_ready and int(dut.unload_data_valid.value):
                beat = unpack(BEAT_FIELDS, int(dut.unload_data.value))
                beats.append([(beat["sym"] >> (6 * lane)) & 63 for lane in range(LANES)])
                if beat["last"]:
                    self.take_data(beats)
                    beats = []

    def take_unload(self, req):
        job = self.running.get(req["job"])
        if job is None:
            self.errors.append(f"unload request for job {req['job']}, which is not decoding")
            return
        job.result = {"req": req, "data": None}
        if req["write"]:
            self.data_owner.append(job)
        else:
            self.close(job)

    def take_data(self, beats):
        if not self.data_owner:
            self.errors.append("unload data without a writing request")
            return
        job = self.data_owner.pop(0)
        job.result["data"] = [sym for beat in beats for sym in beat]
        self.close(job)

    def close(self, job):
        job.done_at = self.cycle
        self.dut._log.debug("job %d (%s) accepted at %s, done at %d", job.job_id, job.code.name, job.accepted_at,
                            job.done_at)
        del self.running[job.job_id]
        del self.active[job.job_id]
        self.finished.append(job)

    def context_words(self, ctx, code, llr):
        words = []
        for col in range(code.nb):
            for word in range(code.z // LANES):
                lanes = 0
                for lane in range(LANES):
                    vn = col * code.z + word * LANES + lane
                    vn_word = pack_array([int(value) for value in llr[vn]], 8)
                    lanes |= vn_word << (lane * 48)
                words.append(pack(CTX_WR_FIELDS, {"ctx": ctx, "col": col, "word": word, "llr": lanes}))
        return words

    async def run_jobs(self, jobs, budget, abort_after=None):
        """Feed the jobs as contexts and job numbers free up and wait for all of them."""
        queue = list(jobs)
        start = self.cycle
        while queue or self.active:
            if queue and self.free_ctx:
                job_id = next((n for n in range(JOBS) if n not in self.active), None)
                if job_id is not None:
                    job = queue.pop(0)
                    self.active[job_id] = job
                    job.job_id = job_id
                    job.ctx = self.free_ctx.pop(0)
                    job.out_addr = 0x1000 * (len(self.finished) + len(queue) + 1)
                    self.pending_writes += self.context_words(job.ctx, job.code, job.llr)
                    while self.pending_writes:
                        await FallingEdge(self.dut.clk)
                    self.submit_queue.append(job)
            if abort_after is not None:
                job, delay = abort_after
                if job.accepted_at is not None and self.cycle >= job.accepted_at + delay:
                    self.abort_job = job.job_id
                    abort_after = None
            await FallingEdge(self.dut.clk)
            assert self.cycle - start < budget, f"jobs not done after {budget} cycles"
            assert not self.errors, self.errors[0]
        await ClockCycles(self.dut.clk, 4)
        assert not self.errors, self.errors[0]


def check_results(jobs, log, aborted=()):
    mismatches = []
    for job in jobs:
        req = job.result["req"]
        if job in aborted:
            continue
        exp = job.expected
        seen = {"status": req["status"], "iters": req["iters"], "weight": req["weight"]}
        want = {"status": exp["status"], "iters": exp["iters"], "weight": exp["weight"]}
        if seen != want:
            mismatches.append(f"job {job.job_id} ({job.code.name}): {seen}, expected {want}")
            continue
        if req["write"] != 1 or req["info_syms"] != job.code.info_symbols or req["out_addr"] != job.out_addr:
            mismatches.append(f"job {job.job_id}: request {req}")
            continue
        data = job.result["data"]
        beats = -(-job.code.info_symbols // LANES)
        if data is None or len(data) != beats * LANES:
            mismatches.append(f"job {job.job_id}: {0 if data is None else len(data) // LANES} beats, expected {beats}")
            continue
        info = data[: job.code.info_symbols]
        if info != exp["info"]:
            wrong = [i for i, (a, b) in enumerate(zip(info, exp["info"])) if a != b]
            mismatches.append(f"job {job.job_id}: {len(wrong)} symbols differ, first at {wrong[0]}")
            continue
        if any(data[job.code.info_symbols :]):
            mismatches.append(f"job {job.job_id}: padding symbols not 0")
    for line in mismatches[:10]:
        log.error(line)
    assert not mismatches, f"{len(mismatches)} of {len(jobs)} frames differ from the model"


async def setup(dut, names):
    rng = random.Random(seed())
    codes = {index: codes_lib.load(name) for index, name in enumerate(names)}
    env = DecoderEnv(dut, rng)
    await env.start(codes)
    return env, codes


def check_aborted(env, victims):
    for victim in victims:
        req = victim.result["req"]
        assert req["status"] == ST_ABORTED and req["write"] == 0, f"aborted job answered {req}"
        assert victim.result["data"] is None
    assert sorted(env.free_ctx) == list(range(CONTEXTS)), f"contexts still held: {env.free_ctx}"


# shared job lists and test bodies
def sweep_jobs(codes, levels, gains, rng):
    """One frame of every code at each noise level, its LLRs scaled by 1 + code index mod gains."""
    jobs = []
    for index, code in codes.items():
        for ebn0 in levels:
            llr = codeword_llrs(code, 1, ebn0, rng, gain=1 + index % gains)[0]
            jobs.append(Job(index, code, llr, 8, rng.integers(0, 12)))
    return jobs


def noise_then_codeword(code, ebn0, iter_limit, rng):
    return [
        Job(0, code, noise_llrs(code, 1, rng)[0], 4, 6),
        Job(0, code, codeword_llrs(code, 1, ebn0, rng)[0], iter_limit, 6),
    ]


async def clean_frames(dut, names, seed_offset, budget):
    env, codes = await setup(dut, names)
    nrng = np.random.default_rng(seed() + seed_offset)
    jobs = [Job(index, code, clean_llrs(code, nrng), 10, 8) for index, code in codes.items()]
    model_results(jobs)
    assert all(job.expected["iters"] == 1 and job.expected["status"] == ST_OK for job in jobs)
    await env.run_jobs(jobs, budget)
    check_results(jobs, dut._log)


async def lone_frames(dut, name, seed_offset, ebn0, iter_limit, budget):
    env, codes = await setup(dut, [name])
    jobs = noise_then_codeword(codes[0], ebn0, iter_limit, np.random.default_rng(seed() + seed_offset))
    model_results(jobs)
    for job in jobs:
        await env.run_jobs([job], budget)
    check_results(jobs, dut._log)


async def two_codes_in_turn(dut, names, repeats, first_ebn0, step, seed_offset):
    """Frames of the two codes in turn at rising Eb/N0, with both unload ports stalling."""
    env, codes = await setup(dut, names)
    nrng = np.random.default_rng(seed() + seed_offset)
    jobs = []
    for repeat in range(repeats):
        for index in (0, 1):
            llr = codeword_llrs(codes[index], 1, first_ebn0 + step * repeat, nrng)[0]
            jobs.append(Job(index, codes[index], llr, 6, 20 + repeat))
    model_results(jobs)
    env.data_ready_rate = 0.7
    env.req_ready_rate = 0.5
    await env.run_jobs(jobs, 140_000)
    check_results(jobs, dut._log)


async def convergence_over(dut, name, levels, seed_offset):
    """Two frames at each Eb/N0 with up to 20 iterations, which must stop at four or more different counts."""
    env, codes = await setup(dut, [name])
    nrng = np.random.default_rng(seed() + seed_offset)
    code = codes[0]
    jobs = []
    for ebn0 in levels:
        for frame in codeword_llrs(code, 2, ebn0, nrng):
            jobs.append(Job(0, code, frame, 20, 4))
    model_results(jobs)
    await env.run_jobs(jobs, 180_000)
    check_results(jobs, dut._log)
    iters = sorted({job.expected["iters"] for job in jobs})
    dut._log.info("iterations seen: %s", iters)
    assert len(iters) >= 4, f"only iteration counts {iters} were exercised"


async def abort_twice(env, victims, neighbour, after, delays):
    """The first victim is aborted mid-decode beside the neighbour and the second while its
    entries are still being read, each followed by its frame in after."""
    jobs = [victims[0], neighbour, after[0], victims[1], after[1]]
    model_results(jobs)
    await env.run_jobs(jobs[:3], 60_000, abort_after=(victims[0], delays[0]))
    await env.run_jobs(jobs[3:], 40_000, abort_after=(victims[1], delays[1]))
    check_aborted(env, victims)
    check_results(jobs, env.dut._log, aborted=victims)


# tests
@cocotb.test(timeout_time=300_000 * CLK_NS, timeout_unit="ns")
async def noise_sweep(dut):
    """Frames of every code over a range of noise levels, bit for bit against the model."""
    names = ["n192_r12", "n384_r13", "n384_r56", "n288_r23"]
    env, codes = await setup(dut, names)
    jobs = sweep_jobs(codes, (1.0, 2.5, 4.0, 6.0), 3, np.random.default_rng(seed()))
    model_results(jobs)
    await env.run_jobs(jobs, 280_000)
    check_results(jobs, dut._log)
    dut._log.info("iterations seen: %s", sorted({job.expected["iters"] for job in jobs}))


@cocotb.test(timeout_time=200_000 * CLK_NS, timeout_unit="ns")
async def convergence_spread(dut):
    """Frames that converge at many different iterations, two in flight at a time."""
    await convergence_over(dut, "n192_r12", np.linspace(2.0, 2.6, 6), 1)


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def iteration_limit(dut):
    """Noise without a codeword fails at the limit with the last syndrome weight."""
    env, codes = await setup(dut, ["n192_r12", "n288_r23"])
    nrng = np.random.default_rng(seed() + 2)
    jobs = []
    for index, limit in ((0, 1), (1, 2), (0, 5), (1, 3)):
        jobs.append(Job(index, codes[index], noise_llrs(codes[index], 1, nrng)[0], limit, 40))
    model_results(jobs)
    assert all(job.expected["status"] == ST_DECODE_FAIL for job in jobs)
    await env.run_jobs(jobs, 90_000)
    check_results(jobs, dut._log)


@cocotb.test(timeout_time=60_000 * CLK_NS, timeout_unit="ns")
async def noise_free(dut):
    """Clean codewords decode in one iteration."""
    await clean_frames(dut, ["n192_r12", "n384_r13", "n384_r56", "n288_r23"], 3, 55_000)


@cocotb.test(timeout_time=150_000 * CLK_NS, timeout_unit="ns")
async def mixed_row_weights(dut):
    """Row weight 12 and row weight 3 codes back to back in the two slots."""
    await two_codes_in_turn(dut, ["n384_r56", "n384_r13"], 4, 1.0, 0.5, 4)


@cocotb.test(timeout_time=40_000 * CLK_NS, timeout_unit="ns")
async def lone_weight12_frames(dut):
    """One row-weight-12 frame at a time, where an iteration's first decisions come soon
    after the last syndrome pass started."""
    await lone_frames(dut, "n384_r56", 7, 4.0, 10, 15_000)


@cocotb.test(timeout_time=110_000 * CLK_NS, timeout_unit="ns")
async def abort_mid_decode(dut):
    """An aborted job drains without writes, frees its context and reports ABORTED."""
    env, codes = await setup(dut, ["n192_r12", "n384_r56"])
    nrng = np.random.default_rng(seed() + 5)
    victims = [Job(1, codes[1], noise_llrs(codes[1], 1, nrng)[0], 30, 6) for _ in range(2)]
    neighbour = Job(0, codes[0], codeword_llrs(codes[0], 1, 2.5, nrng)[0], 10, 6)
    after = [Job(1, codes[1], codeword_llrs(codes[1], 1, 4.0, nrng)[0], 10, 6) for _ in range(2)]
    await abort_twice(env, victims, neighbour, after, (1500, 2))


@cocotb.test(timeout_time=100_000 * CLK_NS, timeout_unit="ns")
async def throughput_n192(dut):
    """Cycles per frame on n192_r12 at six iterations with two frames in flight."""
    env, codes = await setup(dut, ["n192_r12"])
    nrng = np.random.default_rng(seed() + 6)
    code = codes[0]
    frames = 10
    jobs = [Job(0, code, llr, 6, 30) for llr in noise_llrs(code, frames, nrng)]
    model_results(jobs)
    assert all(job.expected["iters"] == 6 for job in jobs)
    await env.run_jobs(jobs, 90_000)
    check_results(jobs, dut._log)
    done = sorted(job.done_at for job in jobs)
    first = min(job.accepted_at for job in jobs)
    steady = (done[-1] - done[1]) / (frames - 2)
    total = (done[-1] - first) / frames
    dut._log.info("n192_r12, 6 iterations: %.0f cycles per frame in steady state, %.0f overall", steady, total)
    assert env.most_running >= 2, "the two decoder slots never held frames at the same time"
    assert steady <= 3600, f"{steady:.0f} cycles per frame, the target is 3600"


# builds
def run(name, sim=None, testcase=None, module="test_kl_decoder", extra_env=None):
    kl_sim.run_cocotb(
        toplevel="kl_decoder",
        sources=SOURCES,
        test_module=module,
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=7,
        sim=sim,
        testcase=testcase,
        timeout_s=3000,
        extra_env=extra_env,
    )


@pytest.mark.unit
@pytest.mark.compiled
def test_kl_decoder():
    run("default")


@pytest.mark.unit
def test_kl_decoder_verilator():
    run("verilator", sim="verilator")

