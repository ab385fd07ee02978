"""Top-level tests of decoding from 64-QAM symbol costs, each a pyuvm test class."""

import os
import zlib

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from cover import COSTS, SYMBOL_BYTES
from env import GUARD_BYTES
from klmodel import code as codes
from klmodel import decoder, hist, job, ratematch
from klmodel.encoder import encode
from klmodel.job import Descriptor
from sequences import AbortSeq, ProgramCodeSeq, wait_not_busy
from stimulus import noiseless_cost_bytes, qam_frame, random_info, sent_labels
from tems_tests import variant
from top_tests import STATUS_HIST_BUSY, TIMEOUT_US, acceptance_frames, non_converging_llrs
from w3_tests import Weight3BaseTest

ID_VALUE = 0x4B4C0104
MAX_COST_E = 1536
THROUGHPUT_ITERATIONS = 6
THROUGHPUT_TARGET = 3600

# Es/N0 points of each code on 64-QAM, from its first frame errors to nearly none
ESN0_POINTS = {
    "n192_r12": (10.5, 11.0, 11.5, 12.5),
    "n384_r13": (7.5, 8.0, 8.5, 9.5),
    "n384_r56": (17.0, 17.5, 18.0, 19.0),
    "w3_n192_r12": (11.5, 12.0, 12.5, 13.5),
    "t_n192_r12": (10.5, 11.0, 11.5, 12.5),
    "t_n384_r56_w3": (17.0, 17.5, 18.0, 19.0),
    "t_n384_r56_ps": (17.5, 18.0, 18.5, 19.5),
}

# costs scaled up so that many labels sit near 255 and a repeat saturates them
HOT_SCALE = 4


def aligned_mask(code):
    return sum(1 << rv for rv, k0 in enumerate(code.k0) if k0 % 6 == 0)


def buffer_symbols(code):
    return code.n - code.punct - code.shorten


def cost_result(code, rv, data, iter_limit, offset):
    costs = ratematch.rx_costs(code, rv, data)
    decisions, used, weight = decoder.decode_costs(code, costs, iter_limit, offset)
    return decisions[0], int(used[0]), int(weight[0])


def hot(data, rng):
    """Cost bytes multiplied up and saturated, with the best label of each symbol kept at 0 or 1."""
    costs = np.frombuffer(data, dtype=np.uint8).astype(np.int64) * HOT_SCALE
    costs = np.minimum(costs + rng.integers(0, 2, size=costs.shape), ratematch.COST_LIMIT)
    return costs.astype(np.uint8).tobytes()


class QamBaseTest(Weight3BaseTest):
    """Picks its codes when it starts, so that a missing code file fails the test and not the import."""

    def pick_codes(self):
        return ("n192_r12",)

    async def configure(self, rings=range(4)):
        self.code_names = self.pick_codes()
        await super().configure(rings)

    def offset_of(self, code):
        return code.job_offset(self.env.model.cnp_offset)

    def cost_descriptor(self, name, data, rv=0, iter_limit=0, slot=None, tag=None):
        code = codes.load(name) if isinstance(name, str) else name
        in_addr = self.layout.take(len(data), unaligned=True)
        self.env.memory.write(in_addr, data)
        out_addr, canary = self.output_buffer(job.info_bytes(code))
        desc = Descriptor(tag=tag or self.tag(), op=COSTS, code=self.code_index[code.name], rv=rv,
                          slot=self.slot() if slot is None else slot, iter_limit=iter_limit,
                          e_bits=len(data) // SYMBOL_BYTES, in_addr=in_addr, out_addr=out_addr,
                          reserved=self.rng.bytes(8))
        return desc, canary

    def expected_job(self, submission, canary):
        item = super().expected_job(submission, canary)
        if submission.descriptor.op == COSTS and item.code is not None and canary is not None:
            item.out_length = len(canary) - GUARD_BYTES
        return item

    def esn0(self, code, point):
        # a code programmed again under another name keeps the points of its own
        name = max((key for key in ESN0_POINTS if code.name.startswith(key)), key=len)
        return ESN0_POINTS[name][point]

    def costs(self, code, rv, esn0, e_symbols=None):
        return qam_frame(code, rv, e_symbols or buffer_symbols(code), esn0, self.rng)[2]

    def noisy(self, name, point, rv=0, e_symbols=None, **fields):
        code = codes.load(name)
        return self.cost_descriptor(code, self.costs(code, rv, self.esn0(code, point), e_symbols), rv=rv, **fields)

    def clean(self, code, rv, e_symbols=None):
        word = encode(code, random_info(code, self.rng))
        return noiseless_cost_bytes(sent_labels(code, rv, e_symbols or buffer_symbols(code), word))

    def chosen(self, code, rv, esn0, iter_limit, wanted, e_symbols=None, tries=200):
        """Cost bytes of a frame whose model decode (iterations, weight) passes wanted."""
        for _ in range(tries):
            data = self.costs(code, rv, esn0, e_symbols)
            _, used, weight = cost_result(code, rv, data, iter_limit, self.offset_of(code))
            if wanted(used, weight):
                return data
        raise AssertionError(f"no {code.name} cost frame at {esn0} dB gives the wanted outcome in {tries} tries")

    def failing(self, code, rv, iterations, esn0=None):
        """Cost bytes that the model decodes with exactly the given iteration count and fails."""
        esn0 = self.esn0(code, 0) - 3.0 if esn0 is None else esn0
        return self.chosen(code, rv, esn0, iterations, lambda used, weight: used == iterations and weight > 0)

    def cost_outcomes(self):
        return [item.results[0].record for jobs, _ in self.env.scoreboard.groups for item in jobs
                if item.submission.descriptor.op == COSTS]

    async def wait_fetch_start(self, address):
        """Waits until a read burst of the LLR client reaches the given input address."""
        started = cocotb.triggers.Event()

        def hook(arid, burst_address, beats, cycle):
            if burst_address <= address < (burst_address & ~15) + 16 * beats:
                started.set()

        self.env.checker.checker.ar_hooks.append(hook)
        await started.wait()
        self.env.checker.checker.ar_hooks.remove(hook)

    def watch_reads(self):
        """Collects the address range of every read burst from now on."""
        bursts = []

        def hook(arid, burst_address, beats, cycle):
            bursts.append((burst_address & ~15, (burst_address & ~15) + 16 * beats))

        self.env.checker.checker.ar_hooks.append(hook)
        return bursts


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class QamDecodeTest(QamBaseTest):
    """ID and CODE_ALIGN, cost frames of the three decoder kinds, a cost job between a NEW and its
    COMBINE, every BAD_DESC case, an encode round trip and the histogram filter."""

    def pick_codes(self):
        return ("n192_r12", "w3_n192_r12", "t_n192_r12", "n384_r13", "n288_r23")

    async def body(self):
        await self.registers()
        await self.frames()
        await self.slot_order()
        await self.refusals()
        await self.round_trip(("n384_r13", "t_n192_r12"))
        await self.histogram()

    async def registers(self):
        seen = await self.read(job.ID)
        assert seen == ID_VALUE, f"ID reads {seen:#010x}, expected {ID_VALUE:#010x}"
        for name in self.code_names:
            code = codes.load(name)
            await self.write(job.CODE_SEL, self.code_index[name])
            seen = await self.read(job.CODE_ALIGN)
            assert seen == aligned_mask(code), f"CODE_ALIGN of {name} reads {seen:#x}, expected {aligned_mask(code):#x}"
            if 0 < aligned_mask(code) < 0xF:
                self.env.cover.hit("code_aligned_partial")

        # nothing is aligned while the entry is not valid, and the register takes no write
        spare = len(self.code_names)
        await ProgramCodeSeq(self.env, spare, codes.load("n192_r12"), commit=False).run()
        await self.write(job.CODE_ALIGN, 0xF)
        seen = await self.read(job.CODE_ALIGN)
        assert seen == 0, f"CODE_ALIGN of an uncommitted entry reads {seen:#x}"
        await self.write(job.CODE_CTRL, job.CODE_COMMIT)
        assert await wait_not_busy(self) == 1, "n192_r12 refused in the spare entry"
        seen = await self.read(job.CODE_ALIGN)
        assert seen == 0xF, f"CODE_ALIGN of n192_r12 reads {seen:#x}"
        await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        await wait_not_busy(self)
        seen = await self.read(job.CODE_ALIGN)
        assert seen == 0, f"CODE_ALIGN after INVALIDATE reads {seen:#x}"

    async def frames(self):
        # one failing and one converging frame of each kind, then punctured and shortened symbols
        # with repeats near 255, over four rings
        items = {ring: [] for ring in range(job.RINGS)}
        number = 0
        for name in ("n192_r12", "w3_n192_r12", "t_n192_r12"):
            code = codes.load(name)
            for point in (1, 3):
                rv = int(self.rng.integers(4))
                length = buffer_symbols(code) if point == 3 else int(self.rng.integers(buffer_symbols(code) // 2,
                                                                                        buffer_symbols(code)))
                items[number % 4].append(self.noisy(name, point, rv=rv, e_symbols=length, iter_limit=3))
                number += 1

        code = codes.load("n384_r13")
        data = hot(self.costs(code, 2, self.esn0(code, 1), 2 * buffer_symbols(code) + 7), self.rng)
        items[number % 4].append(self.cost_descriptor(code, data, rv=2, iter_limit=4))
        items[(number + 1) % 4].append(self.noisy("n192_r12", 0, rv=3, e_symbols=1030, iter_limit=3))
        for ring, ring_items in items.items():
            await self.post(ring, ring_items)
        await self.wait_for_completions()

        records = self.cost_outcomes()
        assert any(record.iterations > 1 for record in records), "no cost frame needs a second iteration"

    async def slot_order(self):
        """NEW, a cost job naming its slot while the NEW is in flight, then a COMBINE: the COMBINE adds
        onto the NEW as if the cost job were not there."""
        code = codes.load("n192_r12")
        slot = 17
        first = self.noisy_decode(code.name, 1.0, rv=0, slot=slot)
        costs = self.cost_descriptor(code, self.costs(code, 1, self.esn0(code, 2)), rv=1, slot=slot, iter_limit=3)
        combine = self.noisy_decode(code.name, 1.0, rv=2, slot=slot, combine=1)
        await self.post(0, [first, costs, combine])
        await self.wait_for_completions()
        valid = await self.read(job.SLOT_VALID)
        expected = self.env.model.harq.valid_mask()
        assert valid == expected, f"SLOT_VALID {valid:#010x}, expected {expected:#010x}"

    async def refusals(self):
        """Each way a cost descriptor is refused, none of which may read its input."""
        good = codes.load("n192_r12")
        unaligned = codes.load("n288_r23")
        rv = next(rv for rv in range(4) if unaligned.k0[rv] % 6)
        bad = []

        def case(base, rv=0, e_symbols=8, **fields):
            # the input is placed whole, so that any read of it shows
            desc, canary = self.cost_descriptor(base, self.clean(base, rv, e_symbols), rv=rv)
            for name, value in fields.items():
                setattr(desc, name, value)
            bad.append((desc, canary))

        case(good, op=3)
        case(good, combine=1)
        case(good, e_bits=0)
        case(good, e_symbols=MAX_COST_E + 1)
        case(good, iter_limit=job.MAX_ITER + 1)
        case(unaligned, rv=rv)
        case(unaligned, rv=rv, code=12)
        case(good, e_symbols=MAX_COST_E + 1, code=12)
        inputs = [(desc.in_addr, desc.in_addr + SYMBOL_BYTES * max(desc.e_bits, 8)) for desc, _ in bad]

        reads = self.watch_reads()
        between = self.cost_descriptor(good, self.clean(good, 3), rv=3, iter_limit=2)
        await self.post(1, bad[:4] + [between] + bad[4:])
        await self.wait_for_completions()
        touched = [(low, high) for low, high in inputs if any(start < high and low < end for start, end in reads)]
        assert not touched, f"refused cost descriptors read their input at {touched}"

    async def round_trip(self, names):
        """Encode, group the output into labels, and decode the noise-free costs of the labels."""
        jobs = []
        for number, name in enumerate(names):
            code = codes.load(name)
            rv = next(rv for rv in (number % 4, 0) if code.k0[rv] % 6 == 0)
            info = random_info(code, self.rng)
            desc, canary = self.encode_descriptor(code, info, rv, 6 * buffer_symbols(code))
            jobs += [(info, item) for item in await self.post(number % 4, [(desc, canary)])]
        await self.wait_for_completions()

        decodes = []
        for info, item in jobs:
            desc = item.submission.descriptor
            code = item.code
            data = bytes(self.env.memory.read(desc.out_addr, ratematch.packed_length(desc.e_bits)))
            bits = ratematch.unpack_bits(data, desc.e_bits)
            labels = (bits.reshape(-1, 6) << np.arange(6)).sum(axis=1)
            decodes.append((info, self.cost_descriptor(code, noiseless_cost_bytes(labels), rv=desc.rv)))
        posted = []
        for number, (_, item) in enumerate(decodes):
            posted += await self.post(number % 4, [item])
        await self.wait_for_completions()

        for (info, _), item in zip(decodes, posted):
            record = item.results[0].record
            code = item.code
            assert record.status == job.OK and record.iterations == 1, (
                f"model needs {record.iterations} iterations for noise-free {code.name} costs ({record})")
            decided = item.results[0].decisions[code.info_index()]
            assert np.array_equal(decided, info[: len(decided)]), f"{code.name}: costs decode to other information"
        self.env.cover.hit("cost_round_trip", len(posted))

    async def histogram(self):
        """A cost decode counts as a first transmission: under FILTER 1 it is counted, under FILTER 2 not."""
        code = codes.load("n192_r12")
        counted = variant(code, "n192_r12_hist", None)
        index = len(self.code_names) + 1
        await self.program(index, counted)
        await self.write(hist.HIST_CLEAR, 1 << index)
        await self.wait_hist_idle()
        await self.write(hist.HIST_CTRL, hist.ctrl_value(filter_mode=hist.FILTER_FIRST))
        await self.post(2, [self.cost_descriptor(counted, self.costs(code, 0, self.esn0(code, 3)), iter_limit=4)])
        await self.wait_for_completions()
        await ClockCycles(self.env.dut.clk, 4 * hist.EVENT_COUNT_CYCLES)
        first = self.cost_outcomes()[-1]
        bin_number = hist.FAIL_BIN if first.status == job.DECODE_FAIL else first.iterations
        seen = await self.read(hist.address(index, bin_number))
        assert seen == 1, f"bin {bin_number} of the cost decode reads {seen} under FILTER 1, expected 1"
        self.env.cover.hit("cost_hist_first_counted")

        await self.write(hist.HIST_CTRL, hist.ctrl_value(filter_mode=hist.FILTER_COMBINED))
        await self.post(2, [self.cost_descriptor(counted, self.costs(code, 1, self.esn0(code, 3)), rv=1,
                                                 iter_limit=4)])
        await self.wait_for_completions()
        await ClockCycles(self.env.dut.clk, 4 * hist.EVENT_COUNT_CYCLES)
        second = self.cost_outcomes()[-1]
        expected = [0] * hist.BINS
        expected[bin_number] += 1
        for number in range(hist.BINS):
            seen = await self.read(hist.address(index, number))
            assert seen == expected[number], (
                f"bin {number} reads {seen} after a cost decode under FILTER 2 ({second}), expected {expected[number]}")
        self.env.cover.hit("cost_hist_filtered_out")
        await self.write(hist.HIST_CTRL, 0)


    async def wait_hist_idle(self, polls=200):
        for _ in range(polls):
            if not (await self.read(job.STATUS)) & STATUS_HIST_BUSY:
                return
        raise AssertionError(f"STATUS.HIST_BUSY still set after {polls} reads")


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class QamErrorTest(QamBaseTest):
    """SLVERR in mid cost fetch, aborts during a cost load and its decode, INVALIDATE under a cost job,
    bit and cost loads beside each other's decodes at a 200-cycle latency, and reset in mid cost load."""

    slow_cycles = 3000
    decode_cycles = 1500

    def pick_codes(self):
        return ("n192_r12", "w3_n192_r12")

    async def body(self):
        # the reset comes first, because it drops the records of every job before it
        await self.reset_in_load()
        await self.read_error()
        await self.aborts()
        await self.invalidate()
        await self.beside()

    async def read_error(self):
        code = codes.load("n192_r12")
        broken = self.cost_descriptor(code, self.costs(code, 0, self.esn0(code, 2)), iter_limit=3)
        middle = broken[0].in_addr + SYMBOL_BYTES * broken[0].e_bits // 2
        self.env.memory.read_errors.append((middle, middle + 1))
        follow = self.noisy("n192_r12", 2, rv=1, iter_limit=3)
        await self.post(0, [broken, follow])
        await self.wait_for_completions()

    async def aborts(self):
        env = self.env
        code = codes.load("n192_r12")

        # during the load, which a slow region holds open
        loading = self.cost_descriptor(code, self.costs(code, 0, self.esn0(code, 2)), iter_limit=3)
        desc = loading[0]
        tail = desc.in_addr + SYMBOL_BYTES * desc.e_bits
        env.memory.slow_regions.append((tail - 1024, tail, self.slow_cycles))
        jobs = await self.post(1, [loading], expect=False)
        await self.wait_fetch_start(desc.in_addr)
        await ClockCycles(env.dut.clk, 200)
        await AbortSeq(env, desc.tag).run()
        self.expect_run(jobs, job.ABORT_FETCH)
        await self.wait_for_completions()

        # while it decodes, beside a bit-LLR frame
        busy = self.cost_descriptor(code, self.failing(code, 1, job.MAX_ITER), rv=1, iter_limit=job.MAX_ITER)
        beside = self.w3_decode("w3_n192_r12", 2.0, rv=1, iter_limit=3)
        jobs = await self.post(1, [busy, beside], expect=False)
        await self.wait_read_done(busy[0].in_addr, SYMBOL_BYTES * busy[0].e_bits)
        await ClockCycles(env.dut.clk, self.decode_cycles)
        await AbortSeq(env, busy[0].tag).run()
        self.expect_run(jobs[:1], job.ABORT_DECODING)
        self.expect_run(jobs[1:])
        await self.wait_for_completions()

    async def invalidate(self):
        env = self.env
        code = variant(codes.load("n192_r12"), "n192_r12_spare", None)
        index = 7
        await self.program(index, code)
        running = self.cost_descriptor(code, self.failing(code, 0, 3), iter_limit=3)
        await self.post(2, [running])
        await self.wait_read_done(running[0].in_addr, SYMBOL_BYTES * running[0].e_bits)
        await ClockCycles(env.dut.clk, 300)
        await self.write(job.CODE_SEL, index)
        await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        env.model.table.invalidate(index)
        status = await self.read(job.CODE_STATUS)
        assert status & 3 == 2, f"CODE_STATUS {status:#x} after INVALIDATE under a cost job, expected BUSY"
        env.cover.hit("cost_invalidate_in_use")

        # a cost descriptor read after it gets BAD_CODE, and BUSY clears once the job has left
        await self.post(2, [self.cost_descriptor(code, self.clean(code, 0), iter_limit=2)])
        await self.wait_for_completions()
        status = await wait_not_busy(self)
        assert status == 0, f"CODE_STATUS {status:#x} once the cost job has completed"

    async def beside(self):
        """Bit and cost frames in turn on one ring at a 200-cycle latency, so that each load runs
        beside a decode of the other kind."""
        env = self.env
        env.memory.read_latency = 200
        env.set_backpressure(0.0)
        code = codes.load("n192_r12")
        items = []
        for number in range(4):
            rv = number % 4
            if number % 2:
                data = self.failing(code, rv, 4)
                items.append(self.cost_descriptor(code, data, rv=rv, iter_limit=4))
            else:
                items.append(self.w3_decode("w3_n192_r12", 1.0, rv=rv, iter_limit=4))
        await self.post(3, items)
        await self.wait_for_completions()
        env.memory.read_latency = self.read_latency
        env.set_backpressure(self.backpressure)

    async def reset_in_load(self):
        env = self.env
        dut = env.dut
        code = codes.load("n192_r12")
        loading = self.cost_descriptor(code, self.costs(code, 0, self.esn0(code, 2), 3 * buffer_symbols(code)))
        desc = loading[0]
        env.memory.slow_regions.append((desc.in_addr + 4096, desc.in_addr + 8192, self.slow_cycles))
        await self.post(0, [loading], expect=False)
        await self.wait_fetch_start(desc.in_addr + 2048)
        await ClockCycles(dut.clk, int(self.rng.integers(10, 200)))
        env.cover.hit("cost_reset_mid_load")

        # the register port is idle here, so the read below is the only access
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await RisingEdge(dut.clk)
        read = cocotb.start_soon(env.axil.read(job.CODE_STATUS, 4))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        response = await read
        seen = int.from_bytes(response.data, "little")
        assert seen == 0, f"CODE_STATUS read in the first cycle after reset gives {seen:#x}"

        env.software = type(env.software)()
        env.model.harq = type(env.model.harq)()
        env.model.table = job.CodeTable()
        env.scoreboard.records.clear()
        await self.configure()
        items = [self.noisy("n192_r12", 3, rv=rv, iter_limit=3) for rv in range(2)]
        items.append(self.w3_decode("w3_n192_r12", 3.0, rv=2, iter_limit=3))
        await self.post(1, items)


@pyuvm.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
class QamDecodeSweepTest(QamBaseTest):
    """Cost frames of an EMS, a weight-3 and two T-EMS codes at four Es/N0 points, punctured and
    shortened codes, repeats that saturate, and erasures."""

    def pick_codes(self):
        return ("n192_r12", "w3_n192_r12", "t_n192_r12", "t_n384_r56_ps", "n384_r13", "n384_r56")

    async def body(self):
        items = {ring: [] for ring in range(job.RINGS)}
        number = 0
        for name in self.code_names:
            code = codes.load(name)
            for point in range(4):
                rv = int(self.rng.integers(4))
                length = buffer_symbols(code)
                if number % 3 == 1:
                    length = int(self.rng.integers(length // 2, length))
                elif number % 3 == 2:
                    length = int(self.rng.integers(length + 1, 3 * length))
                data = self.costs(code, rv, self.esn0(code, point), length)
                if number % 5 == 4:
                    data = hot(data, self.rng)
                iter_limit = int(self.rng.choice([0, 3, 6]))
                items[number % 4].append(self.cost_descriptor(code, data, rv=rv, iter_limit=iter_limit))
                number += 1

        # half the buffer of a punctured and shortened code noise-free, then all-zero costs
        half = codes.load("n384_r13")
        items[number % 4].append(self.cost_descriptor(half, self.clean(half, 1, buffer_symbols(half) // 2), rv=1,
                                                      iter_limit=3))
        blank = codes.load("n384_r56")
        items[(number + 1) % 4].append(self.cost_descriptor(blank, bytes(SYMBOL_BYTES * 40), rv=3, iter_limit=2))

        for ring, ring_items in items.items():
            await self.post(ring, ring_items)
        await self.wait_for_completions()
        statuses = [record.status for record in self.cost_outcomes()]
        self.logger.info(f"model outcomes: {statuses.count(job.OK)} OK, {statuses.count(job.DECODE_FAIL)} DECODE_FAIL")
        assert job.OK in statuses and job.DECODE_FAIL in statuses, "the sweep needs both outcomes"


@pyuvm.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
class QamLongJobTest(QamBaseTest):
    """Cost jobs of E = 1,023, 1,024 and 1,536 symbols, whose input passes 65,535 bytes from the second on."""

    max_cycles = 1_000_000

    def pick_codes(self):
        return ("n192_r12", "t_n384_r56_w3")

    async def body(self):
        items = []
        for number, length in enumerate((1023, 1024, MAX_COST_E)):
            code = codes.load(self.code_names[number % 2])
            assert length > buffer_symbols(code), f"E = {length} does not repeat on {code.name}"
            rv = number % 4
            # the repeats make a frame far stronger, so the low point still fails now and then
            data = self.costs(code, rv, self.esn0(code, 0) - 6.0, length)
            items.append(self.cost_descriptor(code, data, rv=rv, iter_limit=5))
        await self.post(0, items[:2])
        await self.post(1, items[2:])


@pyuvm.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
class QamInterleaveTest(QamBaseTest):
    """Cost and bit-LLR jobs back to back at a 200-cycle read latency: cost then bit, bit then cost,
    and a stream that alternates them over the three decoder kinds."""

    backpressure = 0.0
    read_latency = 200

    def pick_codes(self):
        return ("n192_r12", "w3_n192_r12", "t_n192_r12")

    def job(self, kind, name, rv, iterations):
        code = codes.load(name)
        if kind == "costs":
            return self.cost_descriptor(code, self.failing(code, rv, iterations), rv=rv, iter_limit=iterations)
        data = self.failing_llrs(code, rv, iterations)
        return self.decode_descriptor(code, data, rv=rv, slot=self.slot(), iter_limit=iterations)

    def failing_llrs(self, code, rv, iterations):
        return non_converging_llrs(code, rv, code.buf_len, iterations, self.offset_of(code), self.rng)

    async def body(self):
        for order in (("costs", "bits"), ("bits", "costs")):
            items = [self.job(kind, "n192_r12", rv, 4) for rv, kind in enumerate(order * 2)]
            await self.post(0, items)
            await self.wait_for_completions()

        items = []
        for number in range(9):
            kind = ("costs", "bits")[number % 2]
            name = self.code_names[number % 3]
            items.append(self.job(kind, name, number % 4, 3 + number % 3))
        start = self.env.cycles.now
        await self.post(1, items)
        await self.wait_for_completions()
        self.logger.info(f"alternating stream of {len(items)} frames: {self.env.cycles.now - start} cycles")


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class QamEncodeTest(QamDecodeTest):
    """The encode round trip on every code with an aligned RV, on every aligned RV in turn."""

    def pick_codes(self):
        names = [name for name in codes.names() if codes.expected_reason(name) == codes.ACCEPTED]
        return tuple(name for name in names if aligned_mask(codes.load(name)))[: job.CODES]

    async def body(self):
        await self.round_trip(self.code_names)


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class QamAcceptanceTest(QamBaseTest):
    """100 cost frames over four codes and four Es/N0 points each, compared bit for bit."""

    ring_size_log2 = 6
    cpl_size_log2 = 8
    frames = 100
    max_cycles = 8_000_000

    def pick_codes(self):
        return ("n192_r12", "n384_r13", "w3_n192_r12", "t_n384_r56_w3")

    def chosen_frames(self):
        return acceptance_frames(self.frames)

    async def body(self):
        chosen = set(self.chosen_frames())

        # Every frame is drawn, also those of other shards, so that each one takes the same
        # random numbers, addresses and tag as in a run of all frames.
        items = {ring: [] for ring in range(job.RINGS)}
        for number in range(self.frames):
            name = self.code_names[number % len(self.code_names)]
            code = codes.load(name)
            esn0 = self.esn0(code, (number // len(self.code_names)) % 4)
            rv = int(self.rng.integers(4))
            length = int(self.rng.integers(buffer_symbols(code) // 2, 2 * buffer_symbols(code)))
            item = self.cost_descriptor(code, self.costs(code, rv, esn0, length), rv=rv, slot=number % 32)
            if number in chosen:
                items[number % 4].append(item)
                desc = item[0]
                crc = zlib.crc32(self.env.memory.read(desc.in_addr, SYMBOL_BYTES * desc.e_bits))
                self.logger.info(f"frame {number}: {name} at Es/N0 {esn0} dB, RV {rv}, E {length}, tag {desc.tag}, "
                                 f"cost CRC {crc:08x}")
        for ring, ring_items in items.items():
            if ring_items:
                await self.post(ring, ring_items)

        await self.wait_for_completions()
        statuses = [record.status for record in self.cost_outcomes()]
        self.logger.info(f"model outcomes of the {len(statuses)} frames: {statuses.count(job.OK)} OK, "
                         f"{statuses.count(job.DECODE_FAIL)} DECODE_FAIL")


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class QamThroughputTest(QamBaseTest):
    """Back-to-back n192_r12 cost frames at 6 iterations with a 200-cycle read latency."""

    backpressure = 0.0
    read_latency = 200
    frames = 24
    ring_size_log2 = 6
    cpl_size_log2 = 7
    max_cycles = 2_000_000

    async def body(self):
        code = codes.load("n192_r12")
        items = []
        for number in range(self.frames):
            rv = number % 4
            data = self.failing(code, rv, THROUGHPUT_ITERATIONS)
            items.append(self.cost_descriptor(code, data, rv=rv, iter_limit=THROUGHPUT_ITERATIONS))
        await self.post(0, items)
        await self.wait_for_completions()

        # the two decoder slots fill at the start, run dry at the end and finish in pairs
        times = self.env.checker.checker.cpl_response_cycles[-self.frames:]
        self.logger.info(f"completions at cycles {times}")
        quarter = self.frames // 4
        per_frame = (times[3 * quarter] - times[quarter]) / (2 * quarter)
        with open(os.environ.get("KL_THROUGHPUT_FILE", "throughput.txt"), "w") as handle:
            handle.write(f"{per_frame:.1f}\n")
        self.logger.info(f"throughput: {per_frame:.0f} cycles per frame at 6 iterations (target {THROUGHPUT_TARGET})")
        assert per_frame <= THROUGHPUT_TARGET, f"{per_frame:.0f} cycles per frame, target {THROUGHPUT_TARGET}"
