"""Release tests of klatovy_ldpc: races at the ports and randomized mixed traffic."""

import json
import logging
from collections import Counter, deque

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from axi_checker import AxiChecker, _bit
from axi_memory import KlMemory
from env import GUARD_BYTES, CoverJobModel, KlEnv, ProtocolChecker
from klmodel import code as codes
from klmodel import channel, job, ratematch
from klmodel.encoder import encode
from klmodel.job import Completion, Descriptor, JobResult, Submission
from sequences import AbortSeq, ReadSeq
from stimulus import awgn_llrs, frame, llr_bytes, noise_free_llrs, random_info, sent_bits
from top_tests import CLEAN_EBN0, TIMEOUT_US, KlBaseTest

CODE_NAMES = ("n192_r12", "n288_r23", "n384_r13", "n384_r56")
UNUSED_CODE = 9
ID_DESC = 0
ID_INFO = 2
ID_CPL = 0
ID_DECODED = 1
ID_ENCODED = 2
BY_NAME_CODES = codes.CODE_DIR / "by_name"


class LiteWatch:
    """Port cycle of every register write and every change of irq."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.writes = []
        self.irq_changes = [(0, 0)]
        self._addresses = deque()
        self._data = deque()
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            now = self.env.cycles.now
            if _bit(dut.s_axil_awvalid) and _bit(dut.s_axil_awready):
                self._addresses.append((now, int(dut.s_axil_awaddr.value)))
            if _bit(dut.s_axil_wvalid) and _bit(dut.s_axil_wready):
                self._data.append((now, int(dut.s_axil_wdata.value)))
            while self._addresses and self._data:
                (address_cycle, address), (data_cycle, data) = self._addresses.popleft(), self._data.popleft()
                self.writes.append((max(address_cycle, data_cycle), address, data))
            level = _bit(dut.irq) or 0
            if level != self.irq_changes[-1][1]:
                self.irq_changes.append((now, level))

    def irq_high_between(self, first, last):
        level = 0
        for cycle, value in self.irq_changes:
            if cycle > last:
                break
            if cycle >= first and value:
                return True
            level = value
        return bool(level)

    def irq_rise_after(self, cycle):
        return next((when for when, value in self.irq_changes if when > cycle and value), None)


class FreeMemoryEnv(KlEnv):
    """The environment with a memory that keeps running through a reset of the block."""

    def connect_phase(self):
        dut = self.dut
        self.memory = KlMemory(dut, dut.clk, None, self.cycles)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        for port in ("s_axil", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{port}").setLevel(logging.WARNING)
        self.scoreboard.memory = self.memory
        self.scoreboard.cover = self.cover
        self.model = CoverJobModel(self.memory)


class ReleaseTest(KlBaseTest):
    """Base of the release tests: port watch, write bounds and the closing idle check."""

    env_class = KlEnv

    def build_phase(self):
        self.env = self.env_class("env", self)
        self.failure = None
        self.next_tag = 1
        self.code_index = {}
        self.irq_seen = 0
        self.output_ranges = {ID_DECODED: [], ID_ENCODED: []}
        self.aw_log = []
        self.ar_log = []
        self.bound_errors = []
        self.lite_latency = 2

    async def configure(self, rings=range(4)):
        env = self.env
        if not hasattr(self, "watch"):
            self.watch = LiteWatch(env)
            checker = env.checker.checker
            checker.aw_hooks.append(lambda awid, address, beats, cycle: self.aw_log.append((awid, address, cycle)))
            checker.ar_hooks.append(lambda arid, address, beats, cycle: self.ar_log.append((arid, address, beats, cycle)))
            env.memory.write_hooks.append(self.check_write_bounds)
        await super().configure(rings)
        await self.measure_lite_latency()

    def check_phase(self):
        super().check_phase()
        assert not self.bound_errors, f"{len(self.bound_errors)} writes outside every buffer, first: {self.bound_errors[0]}"

    # writes outside the buffers
    def check_write_bounds(self, awid, address, strobe):
        software = self.env.software
        for lane in range(16):
            if not strobe >> lane & 1:
                continue
            byte = address + lane
            if awid == ID_CPL:
                inside = software.cpl_base <= byte < software.cpl_base + (job.CPL_BYTES << software.cpl_size_log2)
            else:
                inside = any(low <= byte < high for low, high in self.output_ranges.get(awid, ()))
            if not inside:
                message = f"cycle {self.env.cycles.now}: write ID {awid} to {byte:#x} is outside every buffer"
                if len(self.bound_errors) < 20:
                    self.logger.error(message)
                self.bound_errors.append(message)
                return

    def decode_descriptor(self, name, llr_data, **fields):
        desc, canary = super().decode_descriptor(name, llr_data, **fields)
        self.output_ranges[ID_DECODED].append((desc.out_addr, desc.out_addr + len(canary) - GUARD_BYTES))
        return desc, canary

    def encode_descriptor(self, name, info, rv, e_bits):
        desc, canary = super().encode_descriptor(name, info, rv, e_bits)
        self.output_ranges[ID_ENCODED].append((desc.out_addr, desc.out_addr + len(canary) - GUARD_BYTES))
        return desc, canary

    def clean_decode(self, name="n192_r12", rv=0, **fields):
        code = codes.load(name) if isinstance(name, str) else name
        _, word, _ = frame(code, rv, code.buf_len, CLEAN_EBN0, self.rng)
        data = llr_bytes(noise_free_llrs(sent_bits(code, rv, code.buf_len, word)), self.rng)
        return self.decode_descriptor(code, data, rv=rv, **fields)

    def bad_code_descriptor(self, tag=None):
        desc, canary = self.clean_decode(slot=0)
        desc.code = UNUSED_CODE
        if tag is not None:
            desc.tag = tag
        return desc, canary

    # writes that land at a chosen cycle
    def set_backpressure(self, probability):
        """Changes the backpressure in mid-run.

        Clearing a pause generator leaves the channel in its last pause state, so we also release
        the pause, or a channel could stay stalled for good.
        """
        self.env.set_backpressure(probability)
        if probability == 0:
            channels = list(self.env.memory.channels().values())
            channels += [self.env.axil.write_if.aw_channel, self.env.axil.write_if.w_channel,
                         self.env.axil.write_if.b_channel, self.env.axil.read_if.ar_channel,
                         self.env.axil.read_if.r_channel]
            for channel in channels:
                channel.pause = False

    async def measure_lite_latency(self):
        start = self.env.cycles.now
        count = len(self.watch.writes)
        await self.env.axil.write(0x0FC, bytes(4))
        self.lite_latency = next(cycle for cycle, address, _ in self.watch.writes[count:] if address == 0x0FC) - start

    async def write_at(self, cycle, address, data):
        """Starts a register write so that it reaches the port near a cycle, and returns its port cycle."""
        await self.env.cycles.wait_until(cycle - self.lite_latency)
        count = len(self.watch.writes)
        self.env.monitor.register_write(address, data, 0xF)
        await self.env.axil.write(address, data.to_bytes(4, "little"))
        return next(when for when, written, _ in self.watch.writes[count:] if written == address)

    def first_aw(self, awid, after):
        return next((cycle for burst_id, _, cycle in self.aw_log if burst_id == awid and cycle > after), None)

    def first_ar(self, arid, after):
        return next((cycle for burst_id, _, _, cycle in self.ar_log if burst_id == arid and cycle > after), None)

    async def post_and_wait_read(self, ring, items, expect=False):
        """Posts descriptors and waits until the block issues the read of the first one."""
        state = self.env.software.rings[ring]
        entry = state.base + job.DESC_BYTES * state.head
        count = len(self.ar_log)
        jobs = await self.post(ring, items, expect=expect)
        while True:
            for arid, address, beats, cycle in self.ar_log[count:]:
                if arid == ID_DESC and address <= entry < address + 16 * beats:
                    return jobs, cycle
            await RisingEdge(self.env.dut.clk)

    async def completions(self, count):
        await self.wait_for_completions(count=len(self.env.scoreboard.records) + count)

    # closing check
    async def idle_check(self, ring=0, slot=31, name="n192_r12"):
        env = self.env
        await self.wait_for_completions()
        await ClockCycles(env.dut.clk, 200)
        await self.drain()
        status = await self.read(job.STATUS)
        assert status & 1, f"STATUS {status:#x} is not IDLE after every record was written"
        assert env.checker.checker.quiet, "AXI bursts outstanding with every record written"
        for number, state in env.software.rings.items():
            tail = await self.read(job.RING_TAIL + number * job.RING_STRIDE)
            assert tail == state.head, f"ring {number}: RING_TAIL {tail}, RING_HEAD {state.head}"
        head = await self.read(job.CPL_HEAD)
        assert head == env.software.cpl_tail, f"CPL_HEAD {head}, software has taken up to {env.software.cpl_tail}"
        await self.post(ring, [self.clean_decode(name, slot=slot, iter_limit=2)])
        await self.wait_for_completions()


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class AbortRaceTest(ReleaseTest):
    """ABORT swept cycle by cycle across the unload and the record write of a decode, a READ_ERR and a BAD_DESC."""

    backpressure = 0.0
    read_latency = 20

    async def body(self):
        self.offsets = {}
        code = codes.load("n192_r12")
        _, word, _ = frame(code, 0, code.buf_len, CLEAN_EBN0, self.rng)
        clean = llr_bytes(noise_free_llrs(sent_bits(code, 0, code.buf_len, word)), self.rng)
        in_addr = self.layout.take(len(clean), unaligned=True)
        self.env.memory.write(in_addr, clean)

        def decode():
            desc, canary = self.decode_descriptor(code, clean, slot=1, iter_limit=3)
            desc.in_addr = in_addr
            return desc, canary

        await self.sweep("decode", decode, (job.ABORT_FETCH, job.ABORT_DECODING),
                         boundary=lambda after: self.first_aw(ID_DECODED, after), straddle=True)

        failing = self.layout.take(len(clean), unaligned=True)
        self.env.memory.write(failing, clean)
        self.env.memory.read_errors.append((failing + len(clean) - 1, failing + len(clean)))

        def read_error():
            desc, canary = self.decode_descriptor(code, clean, slot=2)
            desc.in_addr = failing
            return desc, canary

        await self.sweep("read_error", read_error, (job.ABORT_FETCH,))

        def bad_descriptor():
            desc, canary = self.clean_decode(slot=3)
            desc.op = 3
            return desc, canary

        await self.sweep("bad_desc", bad_descriptor, ("bad",))

        # an encode has no effect from the read of its input on
        def encode():
            return self.encode_descriptor(code, random_info(code, self.rng), 2, 900)

        # the encoder's record moves by several cycles from run to run, so its sweep is not asked to hit it exactly
        await self.sweep("encode", encode, (job.ABORT_QUEUED,), boundary=lambda after: self.first_ar(ID_INFO, after),
                         exact=False)

        for name, seen in self.offsets.items():
            assert 0 in seen, f"{name}: no abort landed in the cycle of the record's AW"
        await self.idle_check()

    async def trial(self, make, delay, anchor=None):
        """Runs one job and aborts it `delay` cycles after its descriptor read, or after the anchor event."""
        desc, canary = make()
        jobs, ar_cycle = await self.post_and_wait_read(0, [(desc, canary)])
        abort_cycle = None
        start = ar_cycle
        if anchor is not None:
            while anchor(ar_cycle) is None:
                await RisingEdge(self.env.dut.clk)
            start = anchor(ar_cycle)
        if delay is not None:
            abort_cycle = await self.write_at(start + delay, job.ABORT, desc.tag)
        await self.completions(1)
        return jobs[0], ar_cycle, abort_cycle

    async def sweep(self, name, make, phases, boundary=None, straddle=False, exact=True):
        """Aborts one job per trial at a cycle swept across the boundary and the record's AW.

        From the boundary (the output AW of a decode, the input AR of an encode) and from the
        record's AW on, only the result without the abort is legal.
        """
        item, ar_cycle, _ = await self.trial(make, None)
        self.expect_run([item])
        record_delay = self.first_aw(ID_CPL, ar_cycle) - ar_cycle
        unload = boundary(ar_cycle) if boundary is not None else None
        unload_delay = unload - ar_cycle if unload is not None and unload < ar_cycle + record_delay else record_delay
        # the end of decoding moves by a few cycles from run to run, so the window before the boundary is
        # wide, and the aborts after the boundary count from the boundary event itself
        before = 40 if boundary is not None else 6
        trials = [(delay, None) for delay in [unload_delay - 150] + list(range(unload_delay - before, unload_delay - 6, 2))
                  + list(range(unload_delay - 6, unload_delay)) if delay >= 1]
        gap = record_delay - unload_delay
        after = list(range(0, 3)) + list(range(3, gap - 3, max(4, gap // 6))) + list(range(gap - 3, gap + 4))
        if boundary is None:
            trials += [(unload_delay + offset, None) for offset in after if offset < 4 or offset >= gap - 3]
        else:
            trials += [(offset, boundary) for offset in sorted(set(after))]
        seen = set()
        outcomes = Counter()
        last_tag = None
        ordered = sorted(set(trials), key=lambda pair: (pair[1] is not None, pair[0]))
        planned = deque(ordered)
        retries = 0
        while planned:
            delay, anchor = planned.popleft()
            item, ar_cycle, abort_cycle = await self.trial(make, delay, anchor)
            record_cycle = self.first_aw(ID_CPL, ar_cycle)
            unload_cycle = boundary(ar_cycle) if boundary is not None else None
            limit = record_cycle if unload_cycle is None else min(unload_cycle, record_cycle)
            seen.add(abort_cycle - record_cycle)
            strict = abort_cycle >= limit
            outcomes["strict" if strict else "free"] += 1
            normal = self.env.model.fork().run(item.submission)
            alternatives = [[normal]]
            if not strict:
                for phase in phases:
                    if phase == "bad":
                        desc = item.submission.descriptor
                        record = Completion(tag=desc.tag, ring=0, status=job.ABORTED, index=item.submission.index)
                        alternatives.append([JobResult(record)])
                    else:
                        aborted = Submission(0, item.submission.index, item.submission.descriptor, abort=phase)
                        alternatives.append([self.env.model.fork().run(aborted)])
            item.results.append(self.env.model.run(item.submission))
            self.env.scoreboard.expect([item], alternatives)
            last_tag = item.submission.descriptor.tag
            record = next(record for record in self.env.scoreboard.records if record.tag == last_tag)
            unload_offset = "none" if unload_cycle is None else f"{abort_cycle - unload_cycle:+d}"
            self.logger.info(f"{name}: abort at boundary {unload_offset}, at record {abort_cycle - record_cycle:+d}: "
                             f"{job.STATUS_NAMES[record.status]} combined {record.combined}")
            outcomes[job.STATUS_NAMES[record.status]] += 1

            # the record moves by a cycle or two from run to run, so we aim again until one abort lands on it
            if exact and not planned and 0 not in seen and retries < 16:
                retries += 1
                planned.append((delay - (abort_cycle - record_cycle) + (0, 1, -1)[retries % 3], anchor))
        if exact:
            self.offsets[name] = seen
        self.logger.info(f"{name}: abort at record AW offsets {sorted(seen)}")
        self.logger.info(f"{name}: {dict(outcomes)}")
        if straddle:
            assert outcomes["ABORTED"] and outcomes["free"] > outcomes["ABORTED"], (
                f"{name}: the aborts did not straddle the end of decoding: {dict(outcomes)}")

        # a tag whose job has completed must not abort a later job that reuses it
        desc, canary = self.clean_decode(slot=4, iter_limit=2)
        desc.tag = last_tag
        await self.post(0, [(desc, canary)])
        await self.completions(1)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class RingHeadRaceTest(ReleaseTest):
    """RING_HEAD written at every cycle around and during a slow descriptor read, with stale entries in the ring."""

    backpressure = 0.0
    read_latency = 12
    ring = 1
    ring_size_log2 = 2
    descriptor_latency = 30

    async def configure(self):
        await super().configure(rings=[self.ring])
        state = self.env.software.rings[self.ring]
        self.env.memory.slow_regions.append(
            (state.base, state.base + (job.DESC_BYTES << state.size_log2), self.descriptor_latency))
        for entry in range(1 << state.size_log2):
            self.poison(entry)
        self.posted = deque()
        self.read_errors = []
        self.env.checker.checker.ar_hooks.append(self.on_descriptor_read)

    def poison(self, entry):
        state = self.env.software.rings[self.ring]
        stale = Descriptor(tag=0xBAD0 + entry, op=job.DECODE, code=0, e_bits=64, in_addr=0x10, out_addr=0x10)
        self.env.memory.write(state.base + job.DESC_BYTES * entry, stale.pack())

    def on_descriptor_read(self, arid, address, beats, cycle):
        state = self.env.software.rings[self.ring]
        if arid != ID_DESC or not state.base <= address < state.base + (job.DESC_BYTES << state.size_log2):
            return
        entry = (address - state.base) // job.DESC_BYTES
        waiting = next((posted for posted in self.posted if posted["read"] is None), None)
        if waiting is None or waiting["entry"] != entry:
            self.read_errors.append(f"cycle {cycle}: entry {entry} read, next posted unread is {waiting}")
            return
        head_address = job.RING_HEAD + self.ring * job.RING_STRIDE
        writes = [when for when, written, _ in self.watch.writes[waiting["watch_index"]:] if written == head_address]
        if not writes or cycle <= writes[0]:
            self.read_errors.append(f"cycle {cycle}: entry {entry} read before its RING_HEAD write")
        waiting["read"] = cycle

    async def head_write(self, items, when=None):
        """Places descriptors and writes RING_HEAD once, near a chosen cycle, returning the port cycle."""
        state = self.env.software.rings[self.ring]
        size = 1 << state.size_log2
        for desc, canary in items:
            self.env.memory.write(state.base + job.DESC_BYTES * state.head, desc.pack())
            self.env.monitor.stage(self.ring, state.head, desc)
            self.expect_run([self.expected_job(Submission(self.ring, state.head, desc), canary)])
            self.posted.append({"entry": state.head, "watch_index": len(self.watch.writes), "read": None})
            state.head = (state.head + 1) % size
        cycle = self.env.cycles.now + self.lite_latency if when is None else when
        return await self.write_at(cycle, job.RING_HEAD + self.ring * job.RING_STRIDE, state.head)

    async def wait_read(self, entry):
        while entry["read"] is None:
            await RisingEdge(self.env.dut.clk)
        return entry["read"]

    async def settle(self):
        """Waits for every record and puts stale descriptors back into the entries that were read."""
        await self.wait_for_completions()
        for posted in self.posted:
            if posted["read"] is not None:
                self.poison(posted["entry"])
        self.posted = deque(posted for posted in self.posted if posted["read"] is None)
        assert not self.posted, f"descriptors posted and never read: {list(self.posted)}"

    async def race(self, gap, second, rewrite=False):
        """Starts one descriptor read and writes RING_HEAD again `gap` cycles after the read is expected."""
        head_cycle = await self.head_write([self.bad_code_descriptor()])
        entry = self.posted[-1]
        target = head_cycle + self.read_delay + gap
        if rewrite:
            await self.write_at(target, job.RING_HEAD + self.ring * job.RING_STRIDE,
                                self.env.software.rings[self.ring].head)
            target = self.env.cycles.now + 8
        port = await self.head_write(second, when=target)
        read = await self.wait_read(entry)
        await self.settle()
        return port - read

    async def body(self):
        head_cycle = await self.head_write([self.bad_code_descriptor()])
        self.read_delay = await self.wait_read(self.posted[-1]) - head_cycle
        await self.settle()

        offsets = Counter()
        gaps = list(range(-4, 12)) + list(range(12, self.descriptor_latency + self.read_latency + 8, 3))
        for number, gap in enumerate(gaps):
            second = [self.bad_code_descriptor()]
            if number % 3 == 1:
                second.append(self.bad_code_descriptor())
            if number % 5 == 2:
                second = [self.clean_decode(slot=number % 8, iter_limit=2)]
            offsets[await self.race(gap, second)] += 1

        # the same value written again while the read is out must not start a second read
        for gap in (0, 2, self.descriptor_latency // 2):
            await self.race(gap, [self.bad_code_descriptor()], rewrite=True)

        self.logger.info(f"RING_HEAD writes at these offsets from the descriptor AR: {sorted(offsets.items())}")
        assert not self.read_errors, f"{len(self.read_errors)} descriptor reads out of order, first: {self.read_errors[0]}"
        for offset in (-1, 0, 1, 2, self.descriptor_latency // 2):
            assert offsets[offset], f"no RING_HEAD write landed {offset} cycles after a descriptor AR"
        await self.setup_ring(0)
        await self.idle_check(ring=0)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class IrqClearRaceTest(ReleaseTest):
    """W1C of IRQ_STATUS swept across the cycle in which hardware sets CPL, CPL_WRITE_ERR and DESC_ERR."""

    backpressure = 0.0
    read_latency = 12
    write_response_delay = 24
    window = range(-5, 4)

    async def body(self):
        self.kept = Counter()
        for bit in (job.IRQ_CPL, job.IRQ_CPL_WRITE_ERR, job.IRQ_DESC_ERR):
            await self.write(job.IRQ_ENABLE, bit)
            set_delay = None
            for number in range(len(self.window) + 1):
                await self.clear_all()
                delay = None if set_delay is None else set_delay + self.window[number - 1]
                ar_cycle, clear_cycle, seen_high, status = await self.trial(bit, delay)
                if set_delay is None:
                    rise = self.watch.irq_rise_after(ar_cycle)
                    assert rise is not None and status & bit, f"bit {bit}: irq did not rise without a clear"
                    set_delay = rise - ar_cycle
                    continue
                if not status & bit and not seen_high:
                    raise AssertionError(
                        f"IRQ_STATUS bit {bit} lost: cleared at port cycle {clear_cycle}, "
                        f"{clear_cycle - ar_cycle - set_delay} cycles from the irq rise of the calibration run, "
                        "irq never rose and the bit reads 0")
                self.kept["kept" if status & bit else "cleared"] += 1
                self.logger.info(f"bit {bit}: clear at rise {clear_cycle - ar_cycle - set_delay:+d}, "
                                 f"irq seen {seen_high}, bit after {status & bit}")
        assert self.kept["kept"] and self.kept["cleared"], f"the clears did not straddle the set: {self.kept}"
        await self.write(job.IRQ_ENABLE, job.IRQ_CPL | job.IRQ_CPL_WRITE_ERR | job.IRQ_DESC_ERR)
        await self.idle_check()

    async def clear_all(self):
        await ClockCycles(self.env.dut.clk, 20)
        status = await self.read(job.IRQ_STATUS)
        if status:
            await self.write(job.IRQ_STATUS, status)
        assert not await self.read(job.IRQ_STATUS), "IRQ_STATUS does not clear"

    async def trial(self, bit, delay):
        env = self.env
        software = env.software
        ring = 0
        state = software.rings[ring]
        entry = state.base + job.DESC_BYTES * state.head
        record_entry = software.cpl_base + job.CPL_BYTES * software.cpl_tail
        item = self.bad_code_descriptor()
        if bit == job.IRQ_DESC_ERR:
            env.memory.read_errors.append((entry, entry + job.DESC_BYTES))
        if bit == job.IRQ_CPL_WRITE_ERR:
            env.memory.write_errors.append((record_entry, record_entry + job.CPL_BYTES))
            env.memory.write(record_entry, bytes([0xEE]) * job.CPL_BYTES)
        responses = env.checker.checker.cpl_responses
        jobs, ar_cycle = await self.post_and_wait_read(ring, [item])
        clear_cycle = None
        if delay is not None:
            clear_cycle = await self.write_at(ar_cycle + delay, job.IRQ_STATUS, bit)
        while env.checker.checker.cpl_responses == responses:
            await RisingEdge(env.dut.clk)
        await ClockCycles(env.dut.clk, 30)
        status = await self.read(job.IRQ_STATUS)
        seen_high = self.watch.irq_high_between(ar_cycle, env.cycles.now)

        if bit == job.IRQ_CPL_WRITE_ERR:
            env.memory.write_errors.clear()
            await self.skip_record(record_entry)
        else:
            if bit == job.IRQ_DESC_ERR:
                jobs[0].submission.desc_error = True
            self.expect_run(jobs)
            await self.wait_for_completions()
        if bit == job.IRQ_DESC_ERR:
            env.memory.read_errors.clear()
            await self.write(job.RING_CTRL + ring * job.RING_STRIDE, 1)
        return ar_cycle, clear_cycle, seen_high, status

    async def skip_record(self, record_entry):
        """Frees the entry of a record whose write failed, which must be the only new one and unwritten."""
        software = self.env.software
        head = await self.read(job.CPL_HEAD)
        size = 1 << software.cpl_size_log2
        assert (head - software.cpl_tail) % size == 1, f"CPL_HEAD {head} after one failed record write"
        seen = bytes(self.env.memory.read(record_entry, job.CPL_BYTES))
        assert seen == bytes([0xEE]) * job.CPL_BYTES, "a record write that got SLVERR changed memory"
        software.cpl_tail = (software.cpl_tail + 1) % size
        software.cpl_taken += 1
        await self.write(job.CPL_TAIL, software.cpl_tail)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class QuiesceResetTest(ReleaseTest):
    """Rings disabled in mid-traffic, IDLE awaited, then the block reset alone while the memory runs on."""

    env_class = FreeMemoryEnv
    read_latency = 60
    code_names = ("n192_r12", "n288_r23")

    def traffic(self, count):
        items = []
        for number in range(count):
            name = CODE_NAMES[number % 2]
            if number % 5 == 4:
                code = codes.load(name)
                info = random_info(code, self.rng)
                items.append(self.encode_descriptor(code, info, number % 4, code.buf_len + 40))
            else:
                items.append(self.noisy_decode(name, 3.0, rv=number % 4, slot=number, iter_limit=4))
        slow = items[1][0]
        self.env.memory.slow_regions.append((slow.in_addr, slow.in_addr + 64, 1500))
        return items

    async def body(self):
        env = self.env
        dut = env.dut
        items = self.traffic(10)
        jobs = await self.post(0, items[:5], expect=False)
        jobs += await self.post(2, items[5:], expect=False)
        await ClockCycles(dut.clk, int(self.rng.integers(300, 900)))

        for ring in range(job.RINGS):
            await self.write(job.RING_CTRL + ring * job.RING_STRIDE, 0)
        busy_reads = 0
        for _ in range(2000):
            sequence = await ReadSeq(env, job.STATUS).run()
            if sequence.item.result & 1:
                assert env.checker.checker.last_quiet_cycle >= sequence.item.start_cycle, (
                    f"STATUS.IDLE read 1 at cycle {sequence.item.end_cycle} with AXI bursts outstanding")
                break
            busy_reads += 1
            await self.clear_irq()
            await self.drain()
        else:
            raise AssertionError("STATUS.IDLE never read 1 after every ring was disabled")
        assert busy_reads, "the block was idle before the rings were disabled, so nothing was in flight"

        tails = {}
        for ring in (0, 2):
            tails[ring] = await self.read(job.RING_TAIL + ring * job.RING_STRIDE)
        taken = [item for item in jobs if item.submission.index < tails[item.submission.ring]]
        left = [item for item in jobs if item.submission.index >= tails[item.submission.ring]]
        self.expect_run(taken)
        await self.drain()
        assert len(env.scoreboard.records) == len(taken), (
            f"{len(env.scoreboard.records)} records with IDLE, {len(taken)} descriptors were read")
        self.logger.info(f"{len(taken)} jobs ran before IDLE, {len(left)} wait for the restart")

        # reset the block alone, with a register read in the first cycle after it
        await ClockCycles(dut.clk, 10)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await RisingEdge(dut.clk)
        read = cocotb.start_soon(env.axil.read(job.ID, 4))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        response = await read
        assert int.from_bytes(response.data, "little") == job.ID_VALUE, "ID read in the first cycle after reset"
        # the histogram clear after reset runs for 256 cycles, so HIST_BUSY is still set here
        status = await self.read(job.STATUS)
        assert status == 3, f"STATUS {status:#x} after reset"

        env.software = type(env.software)()
        env.model.harq = type(env.model.harq)()
        env.model.table = job.CodeTable()
        await self.configure()
        again = []
        for item in left:
            desc = item.submission.descriptor
            again.append((desc, item.canary))
        again += [self.clean_decode(slot=20 + number, iter_limit=2) for number in range(2)]
        await self.post(1, again)
        await self.idle_check()


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class CompletionFullTest(ReleaseTest):
    """Completions ready while a 4-entry completion ring is full, with slow record write responses."""

    cpl_size_log2 = 2
    write_response_delay = 60
    backpressure = 0.0

    async def configure(self):
        await super().configure()
        self.issued = 0
        self.full_errors = []
        self.env.checker.checker.aw_hooks.append(self.on_record)

    def on_record(self, awid, address, beats, cycle):
        if awid != ID_CPL:
            return
        software = self.env.software
        size = 1 << software.cpl_size_log2
        expected = software.cpl_base + job.CPL_BYTES * (self.issued % size)
        if address != expected:
            self.full_errors.append(f"cycle {cycle}: record {self.issued} written at {address:#x}, entry at {expected:#x}")
        in_use = self.issued - software.cpl_taken
        if in_use >= size - 1:
            self.full_errors.append(f"cycle {cycle}: record {self.issued} written with {in_use} entries in use of {size}")
        self.issued += 1

    async def take_one(self, when=None, count=1):
        """Reads the oldest records and frees their entries, with the CPL_TAIL write near a chosen cycle."""
        if when is not None:
            await self.env.cycles.wait_until(when - self.lite_latency)
        software = self.env.software
        size = 1 << software.cpl_size_log2
        for _ in range(count):
            address = software.cpl_base + job.CPL_BYTES * software.cpl_tail
            self.env.scoreboard.record(bytes(self.env.memory.read(address, job.CPL_BYTES)), software.cpl_taken,
                                       software.cpl_size_log2)
            software.cpl_taken += 1
            software.cpl_tail = (software.cpl_tail + 1) % size
        return await self.write_at(self.env.cycles.now + self.lite_latency, job.CPL_TAIL, software.cpl_tail)

    async def body(self):
        env = self.env
        clk = env.dut.clk
        checker = env.checker.checker
        code = codes.load("n192_r12")
        failing = self.noisy_decode("n192_r12", 3.0, slot=6)
        env.memory.read_errors.append((failing[0].in_addr + 5, failing[0].in_addr + 6))
        items = [self.bad_code_descriptor() for _ in range(4)]
        items += [self.clean_decode(slot=number, iter_limit=2) for number in range(3)]
        items += [self.encode_descriptor(code, random_info(code, self.rng), 1, 700), failing]
        items += [self.bad_code_descriptor() for _ in range(3)]
        responses = checker.cpl_responses
        first_response = len(checker.cpl_response_cycles)
        await self.post(0, items[:6])
        await self.post(1, items[6:])
        total = len(items)

        # three records fill the ring and the fourth BAD_CODE is ready behind them
        await ClockCycles(clk, 6000)
        head = await self.read(job.CPL_HEAD)
        assert head == 3, f"CPL_HEAD {head} with a 4-entry ring that software has not drained"
        tail = await self.read(job.RING_TAIL)
        assert tail >= 4, f"ring 0 RING_TAIL {tail}, the fourth descriptor was not read"
        assert self.issued == 3, f"{self.issued} record writes into a 4-entry ring that software has not drained"
        snapshot = bytes(env.memory.read(env.software.cpl_base, 3 * job.CPL_BYTES))
        await ClockCycles(clk, 2000)
        assert self.issued == 3 and bytes(env.memory.read(env.software.cpl_base, 3 * job.CPL_BYTES)) == snapshot

        # free one entry at a time, each CPL_TAIL write swept across the response of the record it let through
        await self.take_one()
        offsets = Counter()
        step = 0
        while env.software.cpl_taken < total:
            issued = self.issued
            if issued < total:
                for _ in range(400):
                    if self.issued > issued:
                        break
                    await ClockCycles(clk, 10)
                assert self.issued > issued, f"no record written after freeing an entry, {issued} of {total} written"
                aw = [cycle for awid, _, cycle in self.aw_log if awid == ID_CPL][-1]
                port = await self.take_one(when=aw + 2 + self.write_response_delay + step % 9 - 2)
                while checker.cpl_responses - responses < issued + 1:
                    await ClockCycles(clk, 1)
                offsets[port - checker.cpl_response_cycles[first_response + issued]] += 1
                step += 1
            else:
                while checker.cpl_responses - responses < total:
                    await ClockCycles(clk, 10)
                await self.take_one()
        self.logger.info(f"CPL_TAIL writes at these offsets from a record's response: {sorted(offsets.items())}")
        assert not self.full_errors, f"{len(self.full_errors)} record writes into a full ring, first: {self.full_errors[0]}"
        assert offsets[0], "no CPL_TAIL write landed in the cycle of a record's write response"

        # three entries freed at once let three record writes out together, and no fourth
        more = [self.bad_code_descriptor() for _ in range(7)]
        await self.post(2, more)
        await ClockCycles(clk, 1500)
        assert self.issued - env.software.cpl_taken == 3, f"{self.issued - env.software.cpl_taken} records in the ring"
        await self.take_one(count=3)
        await ClockCycles(clk, 4 * self.write_response_delay)
        assert self.issued - env.software.cpl_taken == 3, f"{self.issued - env.software.cpl_taken} records in the ring"
        assert not self.full_errors, f"{len(self.full_errors)} record writes into a full ring, first: {self.full_errors[0]}"
        await self.idle_check()


@pyuvm.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
class MixedTrafficTest(ReleaseTest):
    """Random decodes, encodes and bad descriptors on four rings with aborts, AXI errors, latency and register reads."""

    descriptors = 36
    code_names = CODE_NAMES
    ring_size_log2 = 3
    cpl_size_log2 = 5
    max_cycles = 1_500_000
    stall_cycles = 150_000
    abort_chance = 0.2

    async def configure(self):
        await super().configure()
        self.def_iter = int(self.rng.integers(2, 9))
        await self.write(job.DEF_ITER, self.def_iter)
        self.env.model.def_iter = self.def_iter
        self.posted_jobs = []
        self.slot_codes = {}
        self.aborts = {}
        self.unload_cycles = {}
        self.register_errors = []
        self.producer_done = False
        self.desc_error_entries = {}
        self.stats = Counter()
        self.last_tail = Counter()
        self.posted_count = Counter()
        self.env.checker.checker.aw_hooks.append(self.on_output)
        stage = self.env.monitor.stage

        def count_and_stage(ring, index, desc):
            self.posted_count[ring] += 1
            stage(ring, index, desc)

        self.env.monitor.stage = count_and_stage

    def on_output(self, awid, address, beats, cycle):
        if awid in (ID_DECODED, ID_ENCODED):
            for item in self.posted_jobs:
                desc = item.submission.descriptor
                if address & ~15 == desc.out_addr & ~15 and desc.tag not in self.unload_cycles:
                    self.unload_cycles[desc.tag] = cycle

    # stimulus
    def random_item(self, ring):
        rng = self.rng
        kind = rng.choice(["decode", "encode", "bad"], p=[0.78, 0.15, 0.07])
        name = str(rng.choice(CODE_NAMES))
        code = codes.load(name)
        if kind == "bad":
            desc, canary = self.clean_decode(slot=0)
            choice = int(rng.integers(4))
            if choice == 0:
                # OP 2 is a symbol-cost decode, so the draw of the earlier releases stays and
                # every bad OP is 3
                rng.integers(2, 4)
                desc.op = 3
            elif choice == 1:
                desc.iter_limit = int(rng.integers(31, 32))
            elif choice == 2:
                desc.e_bits = int(rng.choice([0, ratematch.MAX_E + 1]))
            else:
                desc.code = UNUSED_CODE
            self.stats["bad"] += 1
            return desc, canary
        if kind == "encode":
            e_bits = int(rng.integers(code.buf_len // 2, min(2 * code.buf_len, ratematch.MAX_E)))
            desc, canary = self.encode_descriptor(code, random_info(code, rng), int(rng.integers(4)), e_bits)
            if rng.random() < 0.1:
                self.fail_read(desc.in_addr, job.info_bytes(code))
            if rng.random() < 0.06:
                self.fail_write(desc.out_addr, ratematch.packed_length(e_bits))
            self.stats["encode"] += 1
            return desc, canary
        # a slot keeps one code, because a COMBINE reads the slot positions of its own code only
        slot = 8 * ring + int(rng.integers(3))
        name = self.slot_codes.setdefault(slot, name)
        code = codes.load(name)
        rv = int(rng.integers(4))
        e_bits = int(rng.integers(code.buf_len // 2, min(code.buf_len * 3 // 2, ratematch.MAX_E)))
        ebn0 = {"n192_r12": 2.5, "n288_r23": 3.0, "n384_r13": 2.0, "n384_r56": 4.5}[name] + float(rng.uniform(-0.5, 2.0))
        combine = int(rng.random() < 0.5)
        iter_limit = int(rng.choice([0, 1, 2, 3, 4, 6, 8]))
        desc, canary = self.noisy_decode(name, ebn0, rv=rv, e_bits=e_bits, slot=slot, combine=combine,
                                         iter_limit=iter_limit)
        if rng.random() < 0.1:
            self.fail_read(desc.in_addr, desc.e_bits)
        if rng.random() < 0.05:
            self.fail_write(desc.out_addr, job.info_bytes(code))
        if rng.random() < 0.15:
            self.env.memory.slow_regions.append((desc.in_addr, desc.in_addr + desc.e_bits, int(rng.integers(50, 600))))
        self.stats["combine" if combine else "new"] += 1
        return desc, canary

    def fail_read(self, address, length):
        where = address + int(self.rng.integers(length))
        self.env.memory.read_errors.append((where, where + 1))
        if self.rng.random() < 0.5:
            self.env.memory.decode_errors.append((where, where + 1))
        self.stats["read_error"] += 1

    def fail_write(self, address, length):
        where = address + int(self.rng.integers(length))
        self.env.memory.write_errors.append((where, where + 1))
        self.stats["write_error"] += 1

    async def produce(self):
        rng = self.rng
        remaining = self.descriptors
        while remaining:
            ring = int(rng.choice(job.RINGS, p=[0.2, 0.25, 0.25, 0.3]))
            count = min(remaining, int(rng.integers(1, 4)))
            state = self.env.software.rings[ring]
            planted = None
            if rng.random() < 0.08 and ring not in self.desc_error_entries:
                count = 1
                planted = state.head
                entry = state.base + job.DESC_BYTES * state.head
                self.env.memory.read_errors.append((entry, entry + job.DESC_BYTES))
                self.desc_error_entries[ring] = planted
                self.stats["desc_error"] += 1
            items = [self.random_item(ring) for _ in range(count)]
            jobs = await self.post(ring, items, expect=False)
            self.posted_jobs += jobs
            remaining -= count
            for item in jobs:
                desc = item.submission.descriptor
                if planted is not None:
                    item.submission.desc_error = True
                elif self.env.model.check_descriptor(desc) is None and rng.random() < self.abort_chance:
                    # most aborts wait for the descriptor read, the rest test that an unknown tag does nothing
                    entry = state.base + job.DESC_BYTES * item.submission.index
                    wait = bool(rng.random() < 0.75)
                    cocotb.start_soon(self.abort_later(desc.tag, int(rng.integers(0, 2500)), entry, wait))
            if rng.random() < 0.05:
                cocotb.start_soon(self.abort_later(0xF000 + int(rng.integers(0x1000)), 0))
            if rng.random() < 0.1:
                self.set_backpressure(float(rng.choice([0.0, 0.1, 0.3, 0.5])))
                self.env.memory.read_latency = int(rng.integers(4, 160))
            await ClockCycles(self.env.dut.clk, int(rng.integers(0, 400)))
        self.producer_done = True

    def entry_reads(self, entry, since):
        return [cycle for arid, address, beats, cycle in self.ar_log
                if arid == ID_DESC and address <= entry < address + 16 * beats and cycle >= since]

    async def abort_later(self, tag, delay, entry=None, wait=False):
        posted = self.env.cycles.now
        while wait and not self.entry_reads(entry, posted):
            await ClockCycles(self.env.dut.clk, 10)
        await ClockCycles(self.env.dut.clk, delay)
        seen = {record.tag for record in self.env.scoreboard.records}
        start = self.env.cycles.now
        await AbortSeq(self.env, tag).run()
        self.aborts[tag] = {"posted": posted, "entry": entry, "start": start, "end": self.env.cycles.now,
                            "record_seen": tag in seen}
        self.logger.info(f"abort of tag {tag} written at cycles {start} to {self.env.cycles.now}, "
                         f"record {'already' if tag in seen else 'not yet'} read")
        self.stats["abort"] += 1

    async def read_registers(self):
        env = self.env
        software = env.software
        while not self.producer_done or len(env.scoreboard.records) < len(self.posted_jobs):
            await ClockCycles(env.dut.clk, int(self.rng.integers(50, 400)))
            ring = int(self.rng.integers(job.RINGS))
            offset = ring * job.RING_STRIDE
            state = software.rings[ring]
            fixed = {job.ID: job.ID_VALUE, job.DEF_ITER: self.def_iter, job.CNP_OFFSET: job.CNP_OFFSET_RESET,
                     job.CODE_VALID: (1 << len(self.code_names)) - 1, job.RING_SIZE + offset: state.size_log2,
                     job.RING_BASE_LO + offset: state.base & 0xFFFF_FFFF, job.RING_BASE_HI + offset: state.base >> 32,
                     job.CPL_SIZE: software.cpl_size_log2, job.CPL_BASE_LO: software.cpl_base & 0xFFFF_FFFF,
                     0x030: 0, 0x2A0: 0}
            address = int(self.rng.choice(list(fixed) + [job.RING_TAIL + offset, job.STATUS]))
            sequence = await ReadSeq(env, address).run()
            value = sequence.item.result
            if address in fixed and value != fixed[address]:
                self.register_errors.append(f"{address:#05x} read {value:#x}, expected {fixed[address]:#x}")
            elif address == job.RING_TAIL + offset:
                # the tail is followed as a count, the smallest that fits the value, so a lap is never guessed
                size = 1 << state.size_log2
                previous = self.last_tail[ring]
                tail = previous + (value - previous) % size
                if self.posted_count[ring] - previous < size and tail > self.posted_count[ring]:
                    self.register_errors.append(f"ring {ring} RING_TAIL {value} passed RING_HEAD {state.head}")
                self.last_tail[ring] = tail
            elif address == job.STATUS and value & 1:
                if env.checker.checker.last_quiet_cycle < sequence.item.start_cycle:
                    self.register_errors.append(f"STATUS.IDLE read 1 at cycle {sequence.item.end_cycle} while busy")
            self.stats["register_read"] += 1

    async def consume(self):
        env = self.env
        progress = env.cycles.now
        while not self.producer_done or len(env.scoreboard.records) < len(self.posted_jobs):
            if env.cycles.now - progress > self.stall_cycles:
                await self.report_stall()
                raise AssertionError(f"no record for {self.stall_cycles} cycles, {len(env.scoreboard.records)} of "
                                     f"{len(self.posted_jobs)} posted jobs have one")
            await env.wait_irq_or(300)
            await self.clear_irq()
            count = len(env.scoreboard.records)
            await self.drain()
            if len(env.scoreboard.records) > count:
                progress = env.cycles.now
                if len(env.scoreboard.records) // 20 > count // 20:
                    self.logger.info(f"{len(env.scoreboard.records)} records at cycle {env.cycles.now}")
            for record in env.scoreboard.records[count:]:
                if record.status == job.DESC_ERR:
                    state = env.software.rings[record.ring]
                    address = state.base + job.DESC_BYTES * record.index
                    env.memory.read_errors[:] = [region for region in env.memory.read_errors
                                                 if region != (address, address + job.DESC_BYTES)]
                    self.desc_error_entries.pop(record.ring, None)
                    await self.write(job.RING_CTRL + record.ring * job.RING_STRIDE, 1)

    async def report_stall(self):
        """Logs the registers and every job without a record, for the failure report."""
        for address in (job.STATUS, job.CPL_HEAD, job.CPL_TAIL, job.SLOT_VALID, job.IRQ_STATUS):
            self.logger.error(f"stall: register {address:#05x} reads {await self.read(address):#x}")
        for ring in range(job.RINGS):
            offset = ring * job.RING_STRIDE
            tail = await self.read(job.RING_TAIL + offset)
            control = await self.read(job.RING_CTRL + offset)
            self.logger.error(f"stall: ring {ring} RING_TAIL {tail} RING_HEAD {self.env.software.rings[ring].head} "
                              f"RING_CTRL {control}")
        done = {(record.ring, record.index, record.tag) for record in self.env.scoreboard.records}
        for item in self.posted_jobs:
            sub = item.submission
            if (sub.ring, sub.index, 0 if sub.desc_error else sub.descriptor.tag) not in done:
                self.log_job(item, None)
        self.logger.error(f"stall: AXI outstanding reads {self.env.checker.checker.outstanding_reads}, "
                          f"writes {self.env.checker.checker.outstanding_writes}, aborts {sorted(self.aborts)}")
        self.dump()

    async def body(self):
        producer = cocotb.start_soon(self.produce())
        reader = cocotb.start_soon(self.read_registers())
        await cocotb.start_soon(self.consume())
        await producer
        await reader
        self.predict()
        assert not self.register_errors, f"{len(self.register_errors)} register reads wrong, first: {self.register_errors[0]}"
        self.logger.info(f"mixed traffic: {dict(self.stats)}")
        valid = await self.read(job.SLOT_VALID)
        expected = self.env.model.harq.valid_mask()
        assert valid == expected, f"SLOT_VALID {valid:#010x}, expected {expected:#010x}"
        await self.idle_check()

    def predict(self):
        """Predicts every job in post order, taking the outcome of each abort from its record."""
        records = {}
        for record in self.env.scoreboard.records:
            records.setdefault((record.ring, record.index, record.tag), record)
        model = self.env.model
        for item in self.posted_jobs:
            sub = item.submission
            desc = sub.descriptor
            key = (sub.ring, sub.index, 0 if sub.desc_error else desc.tag)
            record = records.get(key)
            abort = self.aborts.get(desc.tag) if not sub.desc_error else None
            sub.abort = None
            if abort is not None and record is not None and record.status == job.ABORTED:
                if abort["record_seen"]:
                    self.env.scoreboard.error(f"tag {desc.tag} ABORTED by an abort issued after its record was read")
                unload = self.unload_cycles.get(desc.tag)
                if unload is not None and unload < abort["start"]:
                    self.env.scoreboard.error(f"tag {desc.tag} ABORTED by an abort issued after its output write began")
                reads = self.entry_reads(abort["entry"], abort["posted"])
                if not reads or abort["end"] < reads[0]:
                    self.env.scoreboard.error(f"tag {desc.tag} ABORTED by an abort written before its descriptor was read")
                if desc.op == job.ENCODE:
                    sub.abort = job.ABORT_QUEUED
                else:
                    sub.abort = job.ABORT_DECODING if record.combined else job.ABORT_FETCH
                self.stats[f"aborted_{sub.abort}"] += 1
            item.results.append(model.run(sub))
            self.env.scoreboard.expect([item])
            self.log_job(item, record)
            if abort is not None:
                self.log_abort(item, abort)
        self.dump()

    def log_abort(self, item, abort):
        """Logs where an abort landed against the port events of its job."""
        sub = item.submission
        unload = self.unload_cycles.get(sub.descriptor.tag)
        reads = self.entry_reads(abort["entry"], abort["posted"])
        fetches = [cycle for arid, address, beats, cycle in self.ar_log
                   if arid != ID_DESC and address <= sub.descriptor.in_addr < address + 16 * beats]
        self.logger.info(f"abort of tag {sub.descriptor.tag} at {abort['start']}: descriptor read at "
                         f"{reads[0] if reads else None}, input read at {fetches[0] if fetches else None}, "
                         f"output write at {unload}")

    def log_job(self, item, record):
        sub = item.submission
        desc = sub.descriptor
        code = item.code.name if item.code is not None else f"code {desc.code}"
        seen = "no record" if record is None else job.STATUS_NAMES.get(record.status, record.status)
        self.logger.info(f"job ring {sub.ring} index {sub.index} tag {desc.tag} op {desc.op} {code} rv {desc.rv} "
                         f"E {desc.e_bits} ITER {desc.iter_limit} slot {desc.slot} combine {desc.combine} "
                         f"abort {sub.abort} desc_error {sub.desc_error}: {seen}")

    def dump(self):
        """Writes every job's descriptor, input bytes and record, so a failing seed can be replayed on the model."""
        records = {(record.ring, record.index, record.tag): record.pack().hex() for record in self.env.scoreboard.records}
        entries = []
        for item in self.posted_jobs:
            sub = item.submission
            desc = sub.descriptor
            length = desc.e_bits if desc.op == job.DECODE else (job.info_bytes(item.code) if item.code else 0)
            length = min(length, ratematch.MAX_E)
            key = (sub.ring, sub.index, 0 if sub.desc_error else desc.tag)
            entries.append({"ring": sub.ring, "index": sub.index, "descriptor": desc.pack().hex(),
                            "input": bytes(self.env.memory.read(desc.in_addr, length)).hex(),
                            "abort": sub.abort, "desc_error": sub.desc_error, "record": records.get(key)})
        state = {"def_iter": self.def_iter, "codes": list(self.code_names), "jobs": entries,
                 "read_errors": self.env.memory.read_errors, "write_errors": self.env.memory.write_errors}
        with open("mixed_jobs.json", "w") as handle:
            json.dump(state, handle)


@pyuvm.test(timeout_time=40 * TIMEOUT_US, timeout_unit="us")
class MixedTrafficLongTest(MixedTrafficTest):
    """The mixed traffic test with a few hundred descriptors."""

    descriptors = 300
    ring_size_log2 = 4
    max_cycles = 12_000_000


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HarqCodeChangeTest(ReleaseTest):
    """COMBINE and short NEW jobs on slots whose previous job used another code or a longer E."""

    code_names = CODE_NAMES

    async def one(self, name, slot, combine, e_bits=None, rv=0):
        code = codes.load(name)
        await self.post(0, [self.noisy_decode(name, 3.0, rv=rv, e_bits=e_bits or code.buf_len, slot=slot,
                                              combine=combine, iter_limit=2)])
        await self.wait_for_completions()
        record = self.env.scoreboard.records[-1]
        expected = self.env.scoreboard.groups[-1][0][0].results[0].record
        same = record.without_phase() == expected.without_phase()
        self.logger.info(f"{name} slot {slot} combine {combine} E {e_bits}: record weight {record.weight}, "
                         f"model {expected.weight}: {'same' if same else 'DIFFERENT'}")

    async def body(self):
        # a longer code combined onto a shorter one
        await self.one("n288_r23", 1, 0)
        await self.one("n384_r56", 1, 1)
        await self.one("n288_r23", 2, 0)
        await self.one("n384_r56", 2, 1, e_bits=1470)

        # the same code, with E shorter than the buffer
        await self.one("n384_r56", 4, 0)
        await self.one("n384_r56", 3, 0, e_bits=1470)
        await self.one("n384_r56", 5, 0)
        await self.one("n384_r56", 5, 1, e_bits=1470)
        await self.one("n192_r12", 6, 0, e_bits=1082, rv=1)
        await self.one("n192_r12", 6, 1, e_bits=1082, rv=1)


class FlushErrorTest(ReleaseTest):
    """Base of the tests that meet a FLUSH with a descriptor read error on the same ring."""

    descriptor_latency = 40

    async def configure(self):
        await super().configure()
        for ring in self.env.software.rings:
            self.slow_descriptors(ring)
        self.error_beats = []
        self.output_beats = []
        self.rounds = []
        self.env.checker.checker.r_beat_hooks.append(self.on_descriptor_beat)
        self.env.memory.write_hooks.append(self.on_write_beat)

    def on_descriptor_beat(self, rid, address, response, last, cycle):
        if rid == ID_DESC and response:
            self.error_beats.append((cycle, address))

    def on_write_beat(self, awid, address, strobe):
        if awid != ID_CPL and strobe:
            self.output_beats.append((address, strobe, self.env.cycles.now))

    def slow_descriptors(self, ring):
        """Slows every descriptor read of a ring, so that reads behind a failing one are still out."""
        state = self.env.software.rings[ring]
        end = state.base + (job.DESC_BYTES << state.size_log2)
        self.env.memory.slow_regions.append((state.base, end, self.descriptor_latency))

    def entry_address(self, ring, index):
        state = self.env.software.rings[ring]
        return state.base + job.DESC_BYTES * index

    def fail_entry(self, ring, index):
        address = self.entry_address(ring, index)
        self.env.memory.read_errors.append((address, address + job.DESC_BYTES))

    def entry_reads(self, ring, index, since):
        address = self.entry_address(ring, index)
        return [cycle for arid, start, beats, cycle in self.ar_log
                if arid == ID_DESC and start & ~15 <= address < (start & ~15) + 16 * beats and cycle >= since]

    def decodes(self, slots):
        return [self.clean_decode(slot=slot, iter_limit=2) for slot in slots]

    async def flush(self, ring):
        return await self.write_at(self.env.cycles.now + self.lite_latency, job.FLUSH, 1 << ring)

    async def wait_record(self, ring, index, status, since, cycles=300_000):
        env = self.env
        deadline = env.cycles.now + cycles
        while not any((record.ring, record.index, record.status) == (ring, index, status)
                      for record in env.scoreboard.records[since:]):
            assert env.cycles.now < deadline, (
                f"no {job.STATUS_NAMES[status]} record for ring {ring} index {index} in {cycles} cycles")
            await env.wait_irq_or(200)
            await self.clear_irq()
            await self.drain()

    async def wait_descriptor_reads(self):
        reads = self.env.checker.checker.reads[ID_DESC]
        while reads:
            await RisingEdge(self.env.dut.clk)

    async def check_paused(self, ring, waiting, since):
        """The ring reads ENABLE 0, and no descriptor posted behind it has a record after 1,500 cycles."""
        control = await self.read(job.RING_CTRL + ring * job.RING_STRIDE)
        assert control & 1 == 0, f"ring {ring} still enabled after a descriptor read error"
        assert self.irq_seen & job.IRQ_DESC_ERR, "IRQ_STATUS.DESC_ERR not set by the descriptor read error"
        await ClockCycles(self.env.dut.clk, 1500)
        await self.clear_irq()
        await self.drain()
        done = {(record.ring, record.index) for record in self.env.scoreboard.records[since:]}
        early = [item.submission.index for item in waiting if (ring, item.submission.index) in done]
        assert not early, f"ring {ring}: entries {early} completed while the ring was paused"

    async def resume(self, ring):
        self.env.memory.read_errors.clear()
        await self.write(job.RING_CTRL + ring * job.RING_STRIDE, 1)

    def check_unused(self, jobs):
        """Neither the input nor the output buffer of a flushed or failed descriptor is touched."""
        for item in jobs:
            desc = item.submission.descriptor
            low, high = desc.in_addr, desc.in_addr + desc.e_bits
            reads = [cycle for arid, start, beats, cycle in self.ar_log
                     if arid != ID_DESC and start < high and low < (start & ~15) + 16 * beats]
            assert not reads, f"ring {item.submission.ring} index {item.submission.index}: input read at {reads}"
            low, high = desc.out_addr, desc.out_addr + item.out_length
            writes = [cycle for address, strobe, cycle in self.output_beats
                      if any(low <= address + lane < high for lane in range(16) if strobe >> lane & 1)]
            assert not writes, f"ring {item.submission.ring} index {item.submission.index}: output written at {writes}"

    def log_reads(self, name, ring, jobs, since):
        """Logs how often each entry was read, and how many reads were out behind the failing one."""
        counts = {item.submission.index: len(self.entry_reads(ring, item.submission.index, since)) for item in jobs}
        position = next(number for number, item in enumerate(jobs) if item.submission.desc_error)
        address = self.entry_address(ring, jobs[position].submission.index)
        returned = next(cycle for cycle, beat in self.error_beats
                        if cycle >= since and address <= beat < address + job.DESC_BYTES)
        behind = sum(1 for item in jobs[position + 1:]
                     if any(cycle < returned for cycle in self.entry_reads(ring, item.submission.index, since)))
        self.logger.info(f"{name}: reads per entry {counts}, {behind} issued behind the failing one before its "
                         f"error beat at cycle {returned}")

    def check_once(self):
        """Every descriptor of every round has exactly one record."""
        counts = Counter((record.ring, record.index, record.tag) for record in self.env.scoreboard.records)
        for name, jobs in self.rounds:
            for item in jobs:
                sub = item.submission
                key = (sub.ring, sub.index, 0 if sub.desc_error else sub.descriptor.tag)
                assert counts[key] == 1, f"{name}: ring {sub.ring} index {sub.index} has {counts[key]} records"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class FlushThenDescErrorTest(FlushErrorTest):
    """A descriptor read error inside a flushed range, on a disabled ring and on a ring that waits at its head."""

    async def body(self):
        # disabled ring, error on the first flushed entry and then on the one before the last
        await self.setup_ring(3, enable=False)
        self.slow_descriptors(3)
        since = self.env.cycles.now
        flushed = await self.post(3, self.decodes(range(20, 26)), expect=False)
        await self.flush_with_error("disabled_first", 3, flushed, 0, self.decodes((26, 27)), since)
        await self.write(job.RING_CTRL + 3 * job.RING_STRIDE, 0)
        since = self.env.cycles.now
        flushed = await self.post(3, self.decodes(range(14, 20)), expect=False)
        await self.flush_with_error("disabled_late", 3, flushed, 4, self.decodes((28, 29)), since)

        # ring 1 waits at its head for slot 6, held by a slow fetch on ring 0, and the error is in the middle
        holder = self.clean_decode(slot=6, iter_limit=2)
        self.env.memory.slow_regions.append((holder[0].in_addr, holder[0].in_addr + holder[0].e_bits, 6000))
        await self.post(0, [holder])
        await ClockCycles(self.env.dut.clk, 300)
        head = await self.post(1, [self.clean_decode(slot=6, combine=1, iter_limit=2)])
        await self.wait_ring_tail(1, head[0].submission.index)
        since = self.env.cycles.now
        flushed = await self.post(1, self.decodes(range(7, 12)), expect=False)
        await self.flush_with_error("waiting", 1, flushed, 2, self.decodes((12, 13)), since)

        await self.idle_check()
        self.check_once()

    async def flush_with_error(self, name, ring, flushed, error, later, since):
        """FLUSH over posted entries, one of whose reads fails, with more entries posted behind the range."""
        failed = flushed[error]
        self.fail_entry(ring, failed.submission.index)
        flush_cycle = await self.flush(ring)
        early = {item.submission.index: self.entry_reads(ring, item.submission.index, since) for item in flushed}
        early = {index: cycles for index, cycles in early.items() if cycles and cycles[0] <= flush_cycle}
        assert not early, f"{name}: entries read before the FLUSH at cycle {flush_cycle}: {early}"
        after = await self.post(ring, later, expect=False)
        for item in flushed:
            item.submission.flushed = item is not failed
        failed.submission.desc_error = True
        self.expect_run(flushed)
        mark = len(self.env.scoreboard.records)

        await self.wait_record(ring, failed.submission.index, job.DESC_ERR, mark)
        await self.check_paused(ring, after, mark)
        await self.resume(ring)
        self.expect_run(after)
        await self.wait_for_completions()
        self.check_unused(flushed)
        self.log_reads(name, ring, flushed + after, since)
        self.rounds.append((name, flushed + after))


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class DescErrorThenFlushTest(FlushErrorTest):
    """A descriptor read error pauses a ring, FLUSH while it is paused, then the ring enabled again."""

    async def body(self):
        await self.pause_and_flush("middle", 2, self.decodes(range(0, 7)), 1, self.decodes((7, 8)))
        # the second round wraps around the end of the ring
        await self.pause_and_flush("first", 2, self.decodes(range(10, 17)), 0, self.decodes((17, 18)))
        await self.idle_check()
        self.check_once()

    async def pause_and_flush(self, name, ring, items, error, later):
        env = self.env
        since = env.cycles.now
        mark = len(env.scoreboard.records)
        state = env.software.rings[ring]
        index = state.head + error
        self.fail_entry(ring, index % (1 << state.size_log2))
        jobs = await self.post(ring, items, expect=False)
        failed = jobs[error]
        self.expect_run(jobs[:error])
        failed.submission.desc_error = True
        self.expect_run([failed])

        await self.wait_record(ring, failed.submission.index, job.DESC_ERR, mark)
        await self.wait_descriptor_reads()
        behind = jobs[error + 1:]
        await self.check_paused(ring, behind, mark)
        tail = await self.read(job.RING_TAIL + ring * job.RING_STRIDE)
        expected = (failed.submission.index + 1) % (1 << state.size_log2)
        assert tail == expected, f"{name}: RING_TAIL {tail} after the DESC_ERR of index {failed.submission.index}"

        await self.flush(ring)
        for item in behind:
            item.submission.flushed = True
        self.expect_run(behind)
        after = await self.post(ring, later, expect=False)
        await self.check_paused(ring, after, mark)
        await self.resume(ring)
        self.expect_run(after)
        await self.wait_for_completions()
        self.check_unused(jobs[error:])
        self.log_reads(name, ring, jobs + after, since)
        self.rounds.append((name, jobs + after))


class RandomStartChecker(AxiChecker):
    """The protocol checker with the reset check left out at the first rising edge with rst_n low.

    The synchronized reset can start low, and then an edge-triggered clear first acts at the first
    rising clock edge, so the values sampled at that edge are still the random start values, as a
    port partner that samples at rising edges would also see them.
    """

    reset_edges = 0

    def _check_reset_quiet(self):
        if _bit(self.dut.rst_n) != 1:
            self.reset_edges += 1
            if self.reset_edges == 1:
                return
        super()._check_reset_quiet()


class RandomStartProtocolChecker(ProtocolChecker):
    def start_of_simulation_phase(self):
        env = self.get_parent()
        self.checker = RandomStartChecker(env.dut, env.cycles, self.logger)


class RandomStartEnv(KlEnv):
    def build_phase(self):
        super().build_phase()
        # the parent class builds the checker, so only its class is changed here
        self.checker.__class__ = RandomStartProtocolChecker


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RandomStartTest(ReleaseTest):
    """The first reset from the simulator's random start state, then one decode and the idle check."""

    env_class = RandomStartEnv

    async def body(self):
        await self.idle_check()


class NamedCodeTest(ReleaseTest):
    """A release test on codes of the folder that only the tests naming them load."""

    code_names = ()
    named_codes = ()
    rings = (0,)

    async def configure(self):
        await super().configure(rings=self.rings)
        self.codes = {}
        for index, name in enumerate(self.named_codes):
            code = codes.load(name, BY_NAME_CODES)
            await self.program(index, code)
            self.codes[name] = code

    def noisy(self, name, ebn0_db, rv=0, word=None, **fields):
        """A decode of a noisy codeword sent whole on one RV, a random one unless given."""
        code = self.codes[name]
        if word is None:
            word = encode(code, random_info(code, self.rng))
        bits = sent_bits(code, rv, code.buf_len, word)
        data = llr_bytes(awgn_llrs(bits, ebn0_db, channel.rate(code, code.buf_len), self.rng), self.rng)
        return self.decode_descriptor(code, data, rv=rv, **fields)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class InvalidateDuringEncodeTest(NamedCodeTest):
    """INVALIDATE of the code of an encode job just after the job's first read of information bits."""

    named_codes = ("n384_r56_full",)
    rings = (0, 1)
    backpressure = 0.0
    # the record waits for its output's responses, so the job stays in the block while we read CODE_STATUS
    write_response_delay = 200

    async def body(self):
        env = self.env
        code = self.codes["n384_r56_full"]
        index = self.code_index[code.name]
        info = random_info(code, self.rng)
        desc, canary = self.encode_descriptor(code, info, 0, ratematch.MAX_E)
        start = env.cycles.now
        jobs = await self.post(0, [(desc, canary)])
        expected = jobs[0].results[0].record
        assert expected.status == job.OK, f"the model ends the encode with {expected}"

        while self.first_ar(ID_INFO, start) is None:
            await RisingEdge(env.dut.clk)
        info_read = self.first_ar(ID_INFO, start)
        await self.write_at(info_read + 1, job.CODE_SEL, index)
        invalidate = await self.write_at(env.cycles.now, job.CODE_CTRL, job.CODE_INVALIDATE)
        env.model.table.invalidate(index)
        self.logger.info(f"information read at cycle {info_read}, INVALIDATE at cycle {invalidate}")

        status = await self.read(job.CODE_STATUS)
        valid = await self.read(job.CODE_VALID)
        assert self.first_aw(ID_CPL, start) is None, "the encode wrote its record before CODE_STATUS was read"
        assert status == 0x2, f"CODE_STATUS {status:#x} with the encode still running, expected BUSY (0x2)"
        assert not valid >> index & 1, f"CODE_VALID {valid:#x} after INVALIDATE"

        # descriptors read after the INVALIDATE are refused at once
        late = await self.post(1, [self.encode_descriptor(code, info, 1, code.buf_len)])
        assert late[0].results[0].record.status == job.BAD_CODE

        await self.wait_for_completions()
        record = next(record for record in env.scoreboard.records if record.tag == desc.tag)
        wanted = Completion(tag=desc.tag, ring=0, status=job.OK, index=jobs[0].submission.index)
        assert record.without_phase() == wanted, f"encode record {record}, expected {wanted}"
        status = await self.read(job.CODE_STATUS)
        assert status == 0, f"CODE_STATUS {status:#x} once the encode has completed, expected 0"

        # the code can be committed again once BUSY has cleared
        await self.program(index, code)
        await self.decode_sent_codewords([(info, jobs[0])])
        await self.idle_check(name=code)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class PuncturedLastSlotTest(NamedCodeTest):
    """Decodes on HARQ slot 31 of codes with 17 and 33 punctured symbols, more than one 16-VN group."""

    named_codes = ("n96_r12_p17", "n96_r12_p33")
    slot = 31

    async def body(self):
        # a second copy of the same codeword is combined onto the first
        code = self.codes["n96_r12_p17"]
        word = encode(code, random_info(code, self.rng))
        runs = (("n96_r12_p17", word, 0, 1), ("n96_r12_p17", word, 1, 10), ("n96_r12_p33", None, 0, 1))
        for name, sent, combine, iter_limit in runs:
            code = self.codes[name]
            assert code.punct > code.z and code.shorten == 0
            jobs = await self.post(0, [self.noisy(name, 2.0, word=sent, slot=self.slot, combine=combine,
                                                  iter_limit=iter_limit)])
            await self.wait_for_completions()
            record = self.env.scoreboard.records[-1]
            self.logger.info(f"{name} combine {combine}: record {record}, model {jobs[0].results[0].record}")

        valid = await self.read(job.SLOT_VALID)
        assert valid == self.env.model.harq.valid_mask(), f"SLOT_VALID {valid:#010x}"
        await self.idle_check(slot=self.slot - 1, name=self.codes["n96_r12_p33"])


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class SlotInvalidateAtDispatchTest(NamedCodeTest):
    """SLOT_INVALIDATE swept cycle by cycle across the dispatch of a COMBINE onto a valid slot."""

    named_codes = ("n96_r12",)
    backpressure = 0.0
    read_latency = 4
    slot = 1
    ebn0 = 1.5
    # The COMBINE takes its slot about 20 cycles after RING_HEAD with this memory. The register
    # master sends the two writes one after the other, so the invalidate lands 3 cycles after the
    # head at the earliest.
    window = range(3, 29)

    def combine_item(self, rv):
        return self.noisy("n96_r12", self.ebn0, rv=rv, slot=self.slot, combine=1, iter_limit=1)

    def two_orders(self, index):
        """A COMBINE whose record and output differ between the two legal orders, and each order's model.

        Keyed by the slot's valid bit afterwards: 1 when the invalidate came first and the COMBINE
        acted as NEW, 0 when the COMBINE added onto the slot and the invalidate followed."""
        for _ in range(20):
            desc, canary = self.combine_item(1)
            submission = Submission(0, index, desc)
            first = self.env.model.fork()
            first.harq.invalidate(self.slot)
            as_new = first.run(submission)
            second = self.env.model.fork()
            combined = second.run(submission)
            second.harq.invalidate(self.slot)
            if as_new.record != combined.record and as_new.output[1] != combined.output[1]:
                return submission, canary, {1: (first, as_new), 0: (second, combined)}
        raise AssertionError("no frame among 20 gives different results in the two orders")

    async def trial(self, offset):
        env = self.env
        state = env.software.rings[0]
        submission, canary, orders = self.two_orders(state.head)
        desc = submission.descriptor
        env.memory.write(state.base + job.DESC_BYTES * state.head, desc.pack())
        env.monitor.stage(0, state.head, desc)
        state.head = (state.head + 1) % (1 << state.size_log2)
        records = len(env.scoreboard.records)

        target = env.cycles.now + self.lite_latency + 4
        head = cocotb.start_soon(self.write_at(target, job.RING_HEAD, state.head))
        invalidate = cocotb.start_soon(self.write_at(target + offset, job.SLOT_INVALIDATE, self.slot))
        head_cycle = await head
        gap = await invalidate - head_cycle

        await self.completions(1)
        new = env.scoreboard.records[records:]
        assert len(new) == 1 and new[0].tag == desc.tag, f"offset {gap}: records {[str(record) for record in new]}"
        valid = (await self.read(job.SLOT_VALID)) >> self.slot & 1
        model, result = orders[valid]
        if new[0].without_phase() != result.record.without_phase():
            self.order_errors.append(f"offset {gap}: slot valid {valid} afterwards, record {new[0]}, "
                                     f"that order gives {result.record}, the other {orders[1 - valid][1].record}")
        item = self.expected_job(submission, canary)
        item.results.append(result)
        env.scoreboard.expect([item])
        env.model.harq = model.harq
        self.logger.info(f"SLOT_INVALIDATE {gap:+d} cycles from RING_HEAD: "
                         f"{'acted as NEW, slot valid' if valid else 'combined, slot invalid'}")
        return gap, valid

    async def body(self):
        self.order_errors = []
        await self.post(0, [self.noisy("n96_r12", self.ebn0, slot=self.slot, iter_limit=1)])
        await self.wait_for_completions()

        # the slot state after a trial is also checked by the next COMBINE, which acts as NEW on an invalid slot
        outcomes = {}
        for offset in self.window:
            gap, valid = await self.trial(offset)
            outcomes.setdefault(gap, set()).add(valid)
            if not valid:
                await self.post(0, [self.combine_item(0)])
                await self.wait_for_completions()

        self.logger.info(f"slot valid afterwards by offset: {sorted(outcomes.items())}")
        assert not self.order_errors, (
            f"{len(self.order_errors)} records disagree with SLOT_VALID, first: {self.order_errors[0]}")
        missing = [offset for offset in self.window if offset not in outcomes]
        assert not missing, f"no SLOT_INVALIDATE landed at these offsets from RING_HEAD: {missing}"
        seen = set().union(*outcomes.values())
        assert seen == {0, 1}, f"the sweep did not straddle the dispatch, slot valid afterwards always {seen}"
        await self.idle_check(name=self.codes["n96_r12"])
