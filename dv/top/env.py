"""pyuvm environment of the top-level testbench: register agent, memory, checkers and scoreboard."""

import logging
import random
from dataclasses import dataclass, field

import cocotb
import galois
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import uvm_agent, uvm_component, uvm_driver, uvm_env, uvm_scoreboard, uvm_sequencer

from axi_checker import AxiChecker
from axi_memory import Cycles, KlMemory, random_pause
from cover import (
    COSTS,
    SYMBOL_BYTES,
    STATUS_POINTS,
    Cover,
    CoverMonitor,
    combine_points,
    cost_frame_points,
    decoded_frame_points,
)
from klmodel import job, ratematch
from klmodel.encoder import encode
from klmodel.job import Completion

GF64 = galois.GF(2**6, irreducible_poly="x^6+x+1")
_SYMBOLS = GF64(np.arange(64))
GALOIS_MUL = np.asarray(_SYMBOLS[:, None] * _SYMBOLS[None, :], dtype=np.int64)
CLOCK_NS = 2
RESET_CYCLES = 8
CANARY = 0xA5
GUARD_BYTES = 16


def syndrome(code, word):
    """H c over GF(64), with galois's products summed by XOR.

    galois's own matrix product is avoided because its compile takes longer than most tests.
    """
    return np.bitwise_xor.reduce(GALOIS_MUL[code.H(), np.asarray(word)[None, :]], axis=1)


class RegDriver(uvm_driver):
    def build_phase(self):
        self.env = self.get_parent().get_parent()

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            master = self.env.axil
            item.start_cycle = self.env.cycles.now
            if item.is_write:
                strobe = item.strobe
                low = (strobe & -strobe).bit_length() - 1
                width = strobe.bit_length() - low
                data = (item.data >> (8 * low)).to_bytes(4, "little")[:width]
                await master.write(item.address + low, data)
                self.env.monitor.register_write(item.address, item.data, strobe)
            else:
                response = await master.read(item.address, 4)
                item.result = int.from_bytes(response.data, "little")
            item.end_cycle = self.env.cycles.now
            self.seq_item_port.item_done()


class RegAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = RegDriver("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


class ProtocolChecker(uvm_component):
    def start_of_simulation_phase(self):
        env = self.get_parent()
        self.checker = AxiChecker(env.dut, env.cycles, self.logger)

    def check_phase(self):
        errors = self.checker.errors + self.get_parent().memory.errors
        assert not errors, f"{len(errors)} AXI protocol errors, first: {errors[0]}"


@dataclass
class RingState:
    base: int
    size_log2: int
    head: int = 0


@dataclass
class SoftwareState:
    rings: dict = field(default_factory=dict)
    cpl_base: int = 0
    cpl_size_log2: int = 1
    cpl_tail: int = 0
    cpl_taken: int = 0
    cpl_responses_base: int = 0


@dataclass
class ExpectedJob:
    submission: job.Submission
    code: object
    out_length: int
    canary: bytes
    results: list


def describe(item):
    sub = item.submission
    desc = sub.descriptor
    code = item.code.name if item.code is not None else f"code {desc.code}"
    return (f"ring {sub.ring} index {sub.index} tag {desc.tag} ({code} op {desc.op} rv {desc.rv} E {desc.e_bits} "
            f"ITER {desc.iter_limit} slot {desc.slot} combine {desc.combine})")


class Scoreboard(uvm_scoreboard):
    """Matches completion records to descriptors and compares records and output buffers with klmodel.job.

    A group holds jobs whose results depend on an order the block is free to choose. Each
    alternative lists one result per job, and the group passes when one alternative matches.
    """

    def build_phase(self):
        self.groups = []
        self.records = []
        self.errors = []
        self.memory = None
        self.cover = None

    def error(self, message):
        self.logger.error(message)
        self.errors.append(message)

    def expect(self, jobs, alternatives=None):
        """jobs: ExpectedJob list with one result each, or with alternatives given as lists of results."""
        if alternatives is None:
            alternatives = [[item.results[0] for item in jobs]]
        self.groups.append((jobs, alternatives))

    @property
    def expected_count(self):
        return sum(len(jobs) for jobs, _ in self.groups)

    def record(self, data, position, size_log2):
        record = Completion.unpack(data)
        reserved = job.record_reserved_bits(data)
        if any(reserved):
            self.error(f"record {position} has reserved bits set: {[hex(word) for word in reserved]}")
        expected_phase = job.phase_of(position, size_log2)
        if record.phase != expected_phase:
            self.error(f"record {position} ({record}) has phase {record.phase}, expected {expected_phase}")
        if record.status in STATUS_POINTS:
            self.cover.hit(STATUS_POINTS[record.status])
        self.records.append(record)

    @staticmethod
    def _key(record):
        return (record.ring, record.index, record.tag)

    def _match(self):
        pending = {}
        for jobs, _ in self.groups:
            for item in jobs:
                sub = item.submission
                tag = 0 if sub.desc_error else sub.descriptor.tag
                pending.setdefault((sub.ring, sub.index, tag), []).append(item)
        found = {}
        for record in self.records:
            candidates = pending.get(self._key(record))
            if not candidates:
                self.error(f"completion record with no descriptor or a second record: {record}")
                continue
            found[id(candidates.pop(0))] = record
        for items in pending.values():
            for item in items:
                self.error(f"no completion record for {describe(item)}")
        return found

    def _compare(self, item, expected, actual):
        problems = []
        if actual is None:
            return ["no record"]
        if expected.record.without_phase() != actual.without_phase():
            problems.append(f"record {actual}, expected {expected.record}")
        desc = item.submission.descriptor
        if self.memory is None or item.out_length == 0:
            return problems
        if expected.record.status == job.WRITE_ERR:
            return problems
        seen = bytes(self.memory.read(desc.out_addr, item.out_length + GUARD_BYTES))
        if expected.output is not None:
            address, data = expected.output
            if seen[: len(data)] != data:
                first = next(i for i in range(len(data)) if seen[i] != data[i])
                problems.append(f"output differs from byte {first} of {len(data)}")
            if seen[len(data) :] != item.canary[len(data) :]:
                problems.append("bytes after the output were written")
        elif seen != item.canary:
            problems.append("output buffer written by a job that writes none")
        return problems

    def extract_phase(self):
        try:
            self._compare_all()
        finally:
            self.cover.write()

    def check_phase(self):
        assert not self.errors, f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}"

    def _compare_all(self):
        found = self._match()
        matched = 0
        for jobs, alternatives in self.groups:
            outcomes = []
            for results in alternatives:
                problems = []
                for item, expected in zip(jobs, results):
                    for problem in self._compare(item, expected, found.get(id(item))):
                        problems.append(f"{describe(item)}: {problem}")
                outcomes.append(problems)
                if not problems:
                    break
            if outcomes[-1]:
                for problem in outcomes[0]:
                    self.error(problem)
            else:
                matched += len(jobs)
                self._check_codewords(jobs, results, found)
                self._count(jobs, results)
        self.logger.info(f"{matched} of {self.expected_count} jobs match the model, {len(self.records)} records")

    def _count(self, jobs, results):
        for item, expected in zip(jobs, results):
            points = list(getattr(expected, "cover", ()))
            if item.submission.descriptor.op == job.DECODE and item.code is not None:
                points += decoded_frame_points(item.code, expected)
            desc = item.submission.descriptor
            if desc.op == COSTS and self.memory is not None:
                decoded = expected.record.status in (job.OK, job.DECODE_FAIL)
                data = bytes(self.memory.read(desc.in_addr, SYMBOL_BYTES * desc.e_bits)) if decoded else b""
                points += cost_frame_points(item.code, desc, expected, data)
            for point in points:
                self.cover.hit(point)

    def _check_codewords(self, jobs, results, found):
        """A zero syndrome means the output is the information part of a codeword."""
        for item, expected in zip(jobs, results):
            record = found.get(id(item))
            desc = item.submission.descriptor
            if record is None or desc.op not in (job.DECODE, COSTS) or record.status != job.OK:
                continue
            code = item.code
            length = job.info_bytes(code)
            info = ratematch.unpack_symbols(bytes(self.memory.read(desc.out_addr, length)), code.info_symbols)
            word = encode(code, info)
            decided = expected.decisions
            if np.any(syndrome(code, word)):
                self.error(f"tag {desc.tag}: encoder model gives a non-codeword")
            if decided is not None and not np.array_equal(word, decided):
                self.error(f"tag {desc.tag}: status OK but the output is not the decoded codeword")


class CoverJobModel(job.JobModel):
    """The job model, with the saturation points of each COMBINE attached to its result."""

    def run(self, submission):
        desc = submission.descriptor
        before = None
        if desc.op == job.DECODE and desc.combine and self.harq.valid[desc.slot]:
            before = self.harq.values[desc.slot].copy()
        result = super().run(submission)
        result.cover = []
        if before is not None and result.slot_values is not None:
            code = self.table.codes[desc.code]
            staging = ratematch.rx(code, desc.rv, self.memory.read(desc.in_addr, desc.e_bits))
            result.cover = combine_points(before, staging)
        return result


class KlEnv(uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        self.rng = np.random.default_rng(cocotb.RANDOM_SEED)
        self.cycles = Cycles(self.dut.clk, CLOCK_NS)
        self.cover = Cover(self.logger)
        self.regs = RegAgent("regs", self)
        self.checker = ProtocolChecker("checker", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.software = SoftwareState()
        self.irq_rises = []

    def connect_phase(self):
        dut = self.dut
        self.memory = KlMemory(dut, dut.clk, dut.rst_n, self.cycles)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        for port in ("s_axil", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{port}").setLevel(logging.WARNING)
        self.scoreboard.memory = self.memory
        self.scoreboard.cover = self.cover
        self.model = CoverJobModel(self.memory)

    def start_of_simulation_phase(self):
        self.monitor = CoverMonitor(self)
        self.monitor.attach(self.checker.checker)

    def set_backpressure(self, probability):
        channels = list(self.memory.channels().values())
        channels += [self.axil.write_if.aw_channel, self.axil.write_if.w_channel, self.axil.write_if.b_channel]
        channels += [self.axil.read_if.ar_channel, self.axil.read_if.r_channel]
        for channel in channels:
            if probability > 0:
                seed = int(self.rng.integers(1 << 32))
                channel.set_pause_generator(random_pause(random.Random(seed), probability))
            else:
                # the channel keeps its last pause state once the generator is gone
                channel.clear_pause_generator()
                channel.pause = False

    async def start(self):
        # In silicon the block's asynchronous clears act on the level of the synchronized reset,
        # while an event-driven simulator acts only on its falling edge, and a random start can
        # leave the synchronizer's flops at 0 with no edge to come. Starting them at 1 gives that
        # edge when rst_n falls before the first clock, and their own start value cannot matter,
        # because rst_n clears them.
        # The synthesized netlist has no flops by these names, and it starts from X anyway.
        synchronizer = getattr(self.dut, "u_reset", None)
        if synchronizer is not None:
            synchronizer.meta_q.value = 1
            synchronizer.sync_q.value = 1

        # reset falls before the first clock edge, so no port is sampled while still unknown
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(self._watch_irq())
        await self.reset()

    async def reset(self, cycles=RESET_CYCLES):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.software = SoftwareState()
        self.model.harq = type(self.model.harq)()
        self.model.table = job.CodeTable()

    async def _watch_irq(self):
        while True:
            await RisingEdge(self.dut.irq)
            self.irq_rises.append((self.cycles.now, self.checker.checker.cpl_responses))

    async def wait_irq_or(self, cycles):
        if self.dut.irq.value == 1:
            return
        await First(RisingEdge(self.dut.irq), ClockCycles(self.dut.clk, cycles))
