"""Top-level tests of klatovy_ldpc, each a pyuvm test class."""

import os
import zlib

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, Event, RisingEdge
from pyuvm import uvm_test

from env import CANARY, GUARD_BYTES, ExpectedJob, KlEnv, RingState, syndrome
from klmodel import code as codes
from klmodel import channel, decoder, job, ratematch
from klmodel.job import Descriptor, Submission
from sequences import (
    AbortSeq,
    CompletionSetupSeq,
    DrainSeq,
    FlushSeq,
    PostSeq,
    ProgramCodeSeq,
    ReadSeq,
    RingSetupSeq,
    WriteSeq,
)
from stimulus import Layout, awgn_llrs, frame, llr_bytes, noise_free_llrs, sent_bits

TIMEOUT_US = int(os.environ.get("KL_TOP_TIMEOUT_US", "4000"))
THROUGHPUT_TARGET = 3600
CODE_NAMES = ["n192_r12", "n384_r13", "n384_r56", "n288_r23"]

# STATUS.HIST_BUSY, set during the 256-cycle histogram clear that follows reset
STATUS_HIST_BUSY = 0x2
CLEAN_EBN0 = 5.0


def codeword_from_bits(code, info, rv, bits):
    """The codeword whose rate-matched bits were sent; the punctured symbols are never sent, so
    they come from the information."""
    word_bits = np.zeros(6 * code.n, dtype=np.int64)
    word_bits[ratematch.buffer_bits(code)[ratematch.positions(code, rv, len(bits))]] = bits
    word = ratematch.bits_to_symbols(word_bits)
    word[: code.punct] = info[: code.punct]
    return word


def acceptance_frames(frames):
    """The frame numbers an acceptance run posts, all by default, or the shard in KL_ACCEPTANCE_FRAMES."""
    listed = os.environ.get("KL_ACCEPTANCE_FRAMES")
    if not listed:
        return list(range(frames))
    total = int(os.environ.get("KL_ACCEPTANCE_TOTAL", "0"))
    assert total == frames, f"the shard was cut from {total} frames, the test has {frames}"
    numbers = [int(text) for text in listed.split(",")]
    assert len(set(numbers)) == len(numbers), f"frames listed twice in the shard {numbers}"
    assert all(0 <= number < frames for number in numbers), f"shard {numbers} outside 0 to {frames - 1}"
    return numbers

class KlBaseTest(uvm_test):
    """Resets the block, sets up rings and codes, runs body() and waits for every completion."""

    backpressure = 0.2
    read_latency = 20
    write_response_delay = 0
    ring_size_log2 = 4
    cpl_size_log2 = 6
    code_names = ("n192_r12",)
    drain_cycles = 400
    max_cycles = 400_000

    def build_phase(self):
        self.env = KlEnv("env", self)
        self.failure = None
        self.next_tag = 1
        self.code_index = {}
        self.irq_seen = 0

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.env.start()
            self.rng = self.env.rng
            self.layout = Layout(0x1_2340_0000, self.rng)
            self.env.memory.read_latency = self.read_latency
            self.env.memory.write_response_delay = self.write_response_delay
            self.env.model.read_errors = self.env.memory.read_errors
            self.env.model.write_errors = self.env.memory.write_errors
            self.env.set_backpressure(self.backpressure)
            await self.configure()
            await self.body()
            await self.wait_for_completions()
        except Exception as failure:
            self.failure = failure
            self.logger.error(f"test stopped: {failure!r}")
        finally:
            self.drop_objection()

    def check_phase(self):
        if self.failure is not None:
            raise self.failure

    # set-up
    async def configure(self, rings=range(4)):
        env = self.env
        cpl_base = self.layout.take(job.CPL_BYTES << self.cpl_size_log2, align=16)
        env.memory.write(cpl_base, bytes(job.CPL_BYTES << self.cpl_size_log2))
        await CompletionSetupSeq(env, cpl_base, self.cpl_size_log2).run()
        env.software.cpl_base = cpl_base
        env.software.cpl_size_log2 = self.cpl_size_log2
        env.software.cpl_responses_base = env.checker.checker.cpl_responses
        for ring in rings:
            await self.setup_ring(ring)
        for index, name in enumerate(self.code_names):
            await self.program(index, codes.load(name))

    async def setup_ring(self, ring, size_log2=None, enable=True):
        size_log2 = size_log2 or self.ring_size_log2
        base = self.layout.take(job.DESC_BYTES << size_log2, align=32)
        await RingSetupSeq(self.env, ring, base, size_log2, enable).run()
        self.env.software.rings[ring] = RingState(base, size_log2)

    async def program(self, index, code):
        sequence = await ProgramCodeSeq(self.env, index, code).run()
        assert sequence.status == 1, f"{code!r} not accepted, CODE_STATUS {sequence.status:#x}"
        self.env.model.load_code(index, code)
        self.code_index[code.name] = index

    async def read(self, address):
        return (await ReadSeq(self.env, address).run()).item.result

    async def write(self, address, data, strobe=0xF):
        await WriteSeq(self.env, address, data, strobe).run()

    # jobs
    def tag(self):
        tag = self.next_tag
        self.next_tag += 1
        return tag

    def output_buffer(self, length):
        address = self.layout.take(length + GUARD_BYTES, unaligned=True)
        canary = bytes([CANARY]) * (length + GUARD_BYTES)
        self.env.memory.write(address, canary)
        return address, canary

    def decode_descriptor(self, name, llr_data, rv=0, slot=0, combine=0, iter_limit=0, tag=None):
        code = codes.load(name) if isinstance(name, str) else name
        in_addr = self.layout.take(len(llr_data), unaligned=True)
        self.env.memory.write(in_addr, llr_data)
        out_addr, canary = self.output_buffer(job.info_bytes(code))
        desc = Descriptor(tag=tag or self.tag(), op=job.DECODE, code=self.code_index[code.name], rv=rv,
                          slot=slot, combine=combine, iter_limit=iter_limit, e_bits=len(llr_data),
                          in_addr=in_addr, out_addr=out_addr, reserved=self.rng.bytes(8))
        return desc, canary

    def encode_descriptor(self, name, info, rv, e_bits):
        code = codes.load(name) if isinstance(name, str) else name
        data = ratematch.pack_symbols(info)
        in_addr = self.layout.take(len(data), unaligned=True)
        self.env.memory.write(in_addr, data)
        out_addr, canary = self.output_buffer(ratematch.packed_length(e_bits))
        desc = Descriptor(tag=self.tag(), op=job.ENCODE, code=self.code_index[code.name], rv=rv,
                          e_bits=e_bits, in_addr=in_addr, out_addr=out_addr, reserved=self.rng.bytes(8))
        return desc, canary

    def noisy_decode(self, name, ebn0_db, rv=0, e_bits=None, **fields):
        code = codes.load(name)
        e_bits = e_bits or code.buf_len
        _, _, data = frame(code, rv, e_bits, ebn0_db, self.rng)
        return self.decode_descriptor(code, data, rv=rv, **fields)

    async def post(self, ring, items, expect=True, **submission_fields):
        """Posts (descriptor, canary) pairs on one ring and, by default, predicts them in post order."""
        sequence = await PostSeq(self.env, ring, [desc for desc, _ in items]).run()
        jobs = []
        for (desc, canary), index in zip(items, sequence.indices):
            jobs.append(self.expected_job(Submission(ring, index, desc, **submission_fields), canary))
        if expect:
            self.expect_run(jobs, submission_fields.get("abort"))
        return jobs

    def expected_job(self, submission, canary):
        desc = submission.descriptor
        code = self.env.model.table.codes[desc.code] if desc.code < job.CODES else None
        length = 0
        if code is not None and desc.op in (job.DECODE, job.ENCODE) and canary is not None:
            length = len(canary) - GUARD_BYTES
        return ExpectedJob(submission, code, length, canary, [])

    async def drain(self):
        await DrainSeq(self.env).run()

    async def wait_for_completions(self, count=None, cycles=None):
        env = self.env
        deadline = env.cycles.now + (cycles or self.max_cycles)
        count = env.scoreboard.expected_count if count is None else count
        while len(env.scoreboard.records) < count:
            if env.cycles.now > deadline:
                raise AssertionError(f"{len(env.scoreboard.records)} of {count} completions after the time limit")
            await env.wait_irq_or(self.drain_cycles)
            await self.clear_irq()
            await self.drain()

    async def stream_throughput(self, code):
        """Streams self.frames non-converging frames of one code at 6 iterations on ring 0 and
        returns the cycles per frame between the completions of the middle half of the stream,
        also written to KL_THROUGHPUT_FILE."""
        items = []
        for number in range(self.frames):
            data = non_converging_llrs(code, number % 4, code.buf_len, 6, self.env.model.cnp_offset, self.rng)
            items.append(self.decode_descriptor(code, data, rv=number % 4, slot=number % 32, iter_limit=6))
        await self.post(0, items)
        await self.wait_for_completions()

        times = self.env.checker.checker.cpl_response_cycles[-self.frames :]
        self.logger.info(f"completions of {code.name} at cycles {times}")

        # the ends are left out because the decoder slots fill at the start and run dry at the end
        # the two slots finish in pairs, so the window spans an even number of gaps
        quarter = self.frames // 4
        per_frame = (times[3 * quarter] - times[quarter]) / (2 * quarter)
        with open(os.environ.get("KL_THROUGHPUT_FILE", "throughput.txt"), "w") as handle:
            handle.write(f"{per_frame:.1f}\n")
        return per_frame

    async def decode_sent_codewords(self, jobs, first_slot=0):
        """Checks by galois that the bits of every completed encode in jobs, (info, job) pairs, whose E covers
        the buffer come from a codeword, then decodes each as noise-free LLRs and returns those decodes,
        which the model must end OK after one iteration."""
        decodes = []
        for info, item in jobs:
            desc = item.submission.descriptor
            code = item.code
            if desc.e_bits < code.buf_len:
                continue
            data = bytes(self.env.memory.read(desc.out_addr, ratematch.packed_length(desc.e_bits)))
            bits = ratematch.unpack_bits(data, desc.e_bits)

            word = codeword_from_bits(code, info, desc.rv, bits)
            assert not np.any(syndrome(code, word)), f"{code.name} rv {desc.rv}: sent bits are not a codeword"

            llrs = llr_bytes(noise_free_llrs(bits), self.rng)
            decodes.append(self.decode_descriptor(code, llrs, rv=desc.rv, slot=(first_slot + len(decodes)) % 32))

        posted = []
        for item in decodes:
            posted += await self.post(len(posted) % 4, [item])
        await self.wait_for_completions()
        for item in posted:
            record = item.results[0].record
            assert record.status == job.OK and record.iterations == 1, (
                f"model needs {record.iterations} iterations for a noise-free {item.code.name} codeword")
        return posted

    async def clear_irq(self):
        status = await self.read(job.IRQ_STATUS)
        if status:
            await self.write(job.IRQ_STATUS, status)
        self.irq_seen |= status
        return status

    def expect_run(self, jobs, abort=None):
        """Predicts posted jobs in the order given, which is the order they take their HARQ slots."""
        for item in jobs:
            item.submission.abort = abort
            item.results.append(self.env.model.run(item.submission))
            self.env.scoreboard.expect([item])

    async def wait_read_done(self, address, length):
        """Waits until the read burst holding the last byte of a buffer has returned."""
        last = (address + length - 1) & ~15
        done = cocotb.triggers.Event()

        def hook(arid, burst_address, beats, error, cycle):
            if (burst_address & ~15) <= last < (burst_address & ~15) + 16 * beats:
                done.set()

        self.env.checker.checker.read_done_hooks.append(hook)
        await done.wait()
        self.env.checker.checker.read_done_hooks.remove(hook)

    async def wait_write_start(self, awid, address):
        """Waits until a write burst of the given ID starts at or after an address."""
        started = Event()

        def hook(burst_id, burst_address, beats, cycle):
            if burst_id == awid and burst_address + 16 * beats > address:
                started.set()

        self.env.checker.checker.aw_hooks.append(hook)
        await started.wait()
        self.env.checker.checker.aw_hooks.remove(hook)

    def read_error(self, desc, response="slverr"):
        """Makes the LLR byte in the middle of a decode job's input answer with an error."""
        middle = desc.in_addr + desc.e_bits // 2
        self.env.memory.read_errors.append((middle, middle + 1))
        if response == "decerr":
            self.env.memory.decode_errors.append((middle, middle + 1))

    async def wait_ring_tail(self, ring, index):
        offset = ring * job.RING_STRIDE
        size = 1 << self.env.software.rings[ring].size_log2
        head = self.env.software.rings[ring].head
        while True:
            tail = await self.read(job.RING_TAIL + offset)
            if (tail - index - 1) % size < (head - index) % size:
                return
            await ClockCycles(self.env.dut.clk, 20)

    async def body(self):
        raise NotImplementedError


def non_converging_llrs(code, rv, e_bits, iterations, offset, rng, ebn0_db=-1.0):
    """LLR bytes of a frame that the model decodes with exactly the given iteration count and fails."""
    while True:
        _, _, data = frame(code, rv, e_bits, ebn0_db, rng)
        staging = ratematch.rx(code, rv, data)
        _, used, weight = decoder.decode(code, ratematch.to_soft(code, staging), iterations, offset)
        if used[0] == iterations and weight[0] > 0:
            return data


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegisterTest(KlBaseTest):
    """Reset values, masks, byte strobes, ring locking and code-table commit reasons."""

    backpressure = 0.3

    async def configure(self):
        pass

    async def body(self):
        model = job.Registers()
        addresses = sorted(set(model.values) | {job.CODE_ENTRY + 4 * entry for entry in range(48)})
        for address in addresses + [0x030, 0x0FC, 0x2A0, 0xFFC]:
            seen = await self.read(address)
            expected = model.read(address) | (STATUS_HIST_BUSY if address == job.STATUS else 0)
            assert seen == expected, f"reset value of {address:#05x} is {seen:#x}, expected {expected:#x}"

        writes = [
            (job.DEF_ITER, 0, 0xF), (job.DEF_ITER, 31, 0xF), (job.DEF_ITER, 7, 0xF), (job.DEF_ITER, 0x1F00, 0x2),
            (job.CNP_OFFSET, 0xFFFF_FF21, 0xF), (job.CNP_OFFSET, 0x0000_0013, 0x1),
            (job.IRQ_ENABLE, 0xFFFF_FFFF, 0xF), (job.IRQ_COALESCE, 0xFFFF_FFFF, 0xF), (job.IRQ_COALESCE, 0x0012_0004, 0xC),
            (job.CODE_SEL, 0xFFFF_FFF3, 0xF), (job.CODE_DIM, 0xFFFF_FFFF, 0xF), (job.CODE_RM, 0x1234_5678, 0x3),
            (job.CODE_K0_01, 0xFFFF_FFFF, 0xF), (job.CODE_K0_23, 0x0ABC_0DEF, 0xF), (job.CODE_ENTRY + 8, 0xFFFF_FFFF, 0xF),
            (job.RING_BASE_LO + 0x20, 0xFFFF_FFFF, 0xF), (job.RING_BASE_HI + 0x40, 0x8765_4321, 0xF),
            (job.RING_SIZE + 0x60, 0xFFFF_FFF5, 0xF), (job.RING_HEAD + 0x60, 0xFFFF_FFFF, 0xF),
            (job.RING_HEAD, 0xFFFF_FFFF, 0xF), (job.CPL_BASE_LO, 0xFFFF_FFFF, 0xF), (job.CPL_BASE_HI, 0x1, 0xF),
            (job.CPL_TAIL, 0xFFFF_FFFF, 0xF), (job.ID, 0, 0xF), (job.STATUS, 0, 0xF), (job.RING_TAIL, 5, 0xF),
            (job.CPL_HEAD, 3, 0xF), (job.SLOT_VALID, 3, 0xF), (job.CODE_VALID, 3, 0xF), (0x0FC, 0xFFFF_FFFF, 0xF),
        ]
        for address, data, strobe in writes:
            await self.write(address, data, strobe)
            model.write(address, data, strobe)
            seen = await self.read(address)
            assert seen == model.read(address), f"after writing {data:#x} strobe {strobe:#x} to {address:#05x}: read {seen:#x}, expected {model.read(address):#x}"

        # ring registers locked while enabled, and RING_SIZE clears head and tail
        ring = 2 * job.RING_STRIDE
        for address, data in ((job.RING_HEAD + ring, 3), (job.RING_SIZE + ring, 4),
                              (job.RING_CTRL + ring, 1), (job.RING_SIZE + ring, 6), (job.RING_BASE_LO + ring, 0x1000),
                              (job.RING_CTRL + ring, 0)):
            await self.write(address, data)
            model.write(address, data)
            for check in (job.RING_BASE_LO + ring, job.RING_SIZE + ring, job.RING_HEAD + ring, job.RING_TAIL + ring):
                seen = await self.read(check)
                assert seen == model.read(check), f"{check:#05x} reads {seen:#x}, expected {model.read(check):#x}"

        await self.commit_reasons()

    async def commit_reasons(self):
        names = codes.names()
        assert any(name.startswith("bad_") for name in names), "no refused test codes in the code folder"
        for index, name in enumerate(names):
            slot = index % job.CODES
            code = codes.load(name)
            expected = codes.expected_reason(name)
            await self.write(job.CODE_SEL, slot)
            if (await self.read(job.CODE_VALID)) >> slot & 1:
                await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
                await self.wait_code_idle()
            sequence = await ProgramCodeSeq(self.env, slot, code).run()
            wanted = (expected << 4) | (expected == codes.ACCEPTED)
            assert sequence.status == wanted, f"{name}: CODE_STATUS {sequence.status:#x}, expected {wanted:#x}"
            if expected == codes.ACCEPTED:
                await self.write(job.CODE_DIM, 0)
                dim = job.code_register_values(code)[0]
                assert await self.read(job.CODE_DIM) == dim, f"{name}: CODE_DIM written while valid"
                await self.write(job.CODE_CTRL, job.CODE_COMMIT)
                status = await self.read(job.CODE_STATUS)
                assert status == 1 | codes.BUSY << 4, f"{name}: second COMMIT gives CODE_STATUS {status:#x}"
                self.env.cover.commit_status(status)
                assert (await self.read(job.CODE_VALID)) >> slot & 1

    async def wait_code_idle(self):
        for _ in range(200):
            if not (await self.read(job.CODE_STATUS)) & 2:
                return
        raise AssertionError("code stays BUSY after INVALIDATE")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class DecodeSweepTest(KlBaseTest):
    """Frames on n192_r12 over a range of Eb/N0, spread over the four rings."""

    ebn0_points = (1.0, 1.5, 2.0, 2.5, 3.0, 4.0)
    frames_per_point = 2

    async def body(self):
        items = {ring: [] for ring in range(4)}
        for point, ebn0 in enumerate(self.ebn0_points):
            for number in range(self.frames_per_point):
                ring = (point + number) % 4
                rv = int(self.rng.integers(4))
                iter_limit = int(self.rng.choice([0, 4, 12, 30]))
                slot = 8 * ring + number % 8
                items[ring].append(self.noisy_decode("n192_r12", ebn0, rv=rv, slot=slot, iter_limit=iter_limit))
        for ring, ring_items in items.items():
            await self.post(ring, ring_items)


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class AcceptanceTest(KlBaseTest):
    """200 frames across the four codes and a range of Eb/N0, compared bit for bit."""

    code_names = tuple(CODE_NAMES)
    ring_size_log2 = 6
    cpl_size_log2 = 8
    frames = 200
    max_cycles = 6_000_000

    async def body(self):
        points = {"n192_r12": (1.0, 1.5, 2.0, 3.0), "n384_r13": (1.5, 2.0, 2.5, 3.5),
                  "n384_r56": (3.0, 3.5, 4.0, 5.0), "n288_r23": (1.5, 2.0, 2.5, 3.5)}
        chosen = set(acceptance_frames(self.frames))

        # Every frame is drawn, also those of other shards, so that each one takes the same
        # random numbers, addresses and tag as in a run of all frames.
        items = {ring: [] for ring in range(4)}
        for number in range(self.frames):
            name = self.code_names[number % len(self.code_names)]
            ebn0 = points[name][(number // len(self.code_names)) % 4]
            ring = number % 4
            rv = int(self.rng.integers(4))
            code = codes.load(name)
            e_bits = int(self.rng.integers(code.buf_len // 2, min(2 * code.buf_len, ratematch.MAX_E)))
            item = self.noisy_decode(name, ebn0, rv=rv, e_bits=e_bits, slot=number % 32)
            if number in chosen:
                items[ring].append(item)
                desc = item[0]
                crc = zlib.crc32(self.env.memory.read(desc.in_addr, desc.e_bits))
                self.logger.info(f"frame {number}: {name} at {ebn0} dB, RV {rv}, E {e_bits}, tag {desc.tag}, "
                                 f"LLR CRC {crc:08x}")
        for ring, ring_items in items.items():
            if ring_items:
                await self.post(ring, ring_items)

        await self.wait_for_completions()
        records = [item.results[0].record for jobs, _ in self.env.scoreboard.groups for item in jobs]
        statuses = [record.status for record in records]
        self.logger.info(f"model outcomes of the {len(statuses)} frames: {statuses.count(job.OK)} OK, "
                         f"{statuses.count(job.DECODE_FAIL)} DECODE_FAIL")


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class EncodeTest(KlBaseTest):
    """Encode jobs on every code, galois on the sent codewords, then noise-free decodes of the block's own bits."""

    code_names = tuple(CODE_NAMES)

    async def body(self):
        jobs = []
        for name in self.code_names:
            code = codes.load(name)
            for rv in range(4):
                info = self.rng.integers(0, 64, size=code.info_symbols)
                e_bits = code.buf_len + int(self.rng.integers(0, 200)) if rv != 3 else int(self.rng.integers(1, code.buf_len))
                desc, canary = self.encode_descriptor(code, info, rv, e_bits)
                jobs += [(info, job_item) for job_item in await self.post(rv, [(desc, canary)])]
        await self.wait_for_completions()
        await self.decode_sent_codewords(jobs)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class PunctureShortenTest(KlBaseTest):
    """All-zero LLRs, unsent symbols and the punctured and shortened codes."""

    code_names = ("n192_r12", "n384_r13", "n384_r56")

    async def body(self):
        items = []
        for name in self.code_names:
            code = codes.load(name)
            items.append(self.decode_descriptor(code, bytes(code.buf_len), slot=len(items)))
            short = int(self.rng.integers(code.buf_len // 2, code.buf_len - 6))
            items.append(self.noisy_decode(name, 6.0, rv=1, e_bits=short, slot=len(items), iter_limit=20))
            items.append(self.noisy_decode(name, CLEAN_EBN0, rv=2, slot=len(items)))
        await self.post(0, items)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class RowWeightTest(KlBaseTest):
    """Row weight 12 and row weight 3 jobs back to back in one ring."""

    code_names = ("n384_r56", "n384_r13")

    async def body(self):
        items = []
        for number in range(6):
            name = self.code_names[number % 2]
            ebn0 = 4.0 if name == "n384_r56" else 3.0
            items.append(self.noisy_decode(name, ebn0, rv=number % 4, slot=number, iter_limit=8))
        start = self.env.cycles.now
        await self.post(0, items)
        await self.wait_for_completions()
        self.logger.info(f"{len(items)} alternating row-weight jobs took {self.env.cycles.now - start} cycles")


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HarqTest(KlBaseTest):
    """Two in-flight descriptors on one slot in one ring, then two on one slot across rings."""

    async def body(self):
        code = codes.load("n192_r12")
        _, word, _ = frame(code, 0, code.buf_len, 2.0, self.rng)
        rate = channel.rate(code)

        def version(rv, ebn0):
            bits = sent_bits(code, rv, code.buf_len, word)
            return llr_bytes(awgn_llrs(bits, ebn0, rate, self.rng), self.rng)

        # one ring: NEW then COMBINE, posted together
        first = self.decode_descriptor(code, version(0, 1.0), rv=0, slot=5, combine=0)
        second = self.decode_descriptor(code, version(2, 1.0), rv=2, slot=5, combine=1)
        await self.post(1, [first, second])
        await self.wait_for_completions()

        # SLOT_INVALIDATE makes the next COMBINE act as NEW
        assert (await self.read(job.SLOT_VALID)) >> 5 & 1, "slot 5 not valid after its NEW"
        await self.write(job.SLOT_INVALIDATE, 5)
        self.env.model.harq.invalidate(5)
        assert not (await self.read(job.SLOT_VALID)) >> 5 & 1, "SLOT_INVALIDATE left slot 5 valid"
        await self.post(1, [self.decode_descriptor(code, version(1, 2.0), rv=1, slot=5, combine=1)])
        await self.wait_for_completions()

        # repetition and combining far past 127, where a wrapping sum would flip signs
        strong = sent_bits(code, 0, ratematch.MAX_E, word)
        values = np.where(strong == 0, 31, -32)
        values[::7] = -values[::7] // 2
        saturating = [self.decode_descriptor(code, llr_bytes(values, self.rng), slot=7, combine=combine)
                      for combine in (0, 1, 1)]
        await self.post(3, saturating)
        await self.wait_for_completions()
        assert np.max(np.abs(self.env.model.harq.values[7])) == ratematch.LLR_LIMIT

        # across rings: both orders are legal, so both are predicted
        near = self.decode_descriptor(code, version(1, 1.5), rv=1, slot=5, combine=1)
        far = self.decode_descriptor(code, version(3, 1.5), rv=3, slot=5, combine=1)
        near_jobs = await self.post(2, [near], expect=False)
        far_jobs = await self.post(0, [far], expect=False)
        items = near_jobs + far_jobs
        alternatives = []
        for order in ((0, 1), (1, 0)):
            model = self.env.model.fork()
            results = [None, None]
            for position in order:
                results[position] = model.run(items[position].submission)
            alternatives.append(results)
        for item, result in zip(items, alternatives[0]):
            item.results.append(result)
        self.env.scoreboard.expect(items, alternatives)
        await self.wait_for_completions()


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class ReadErrorTest(KlBaseTest):
    """SLVERR in the middle of LLR fetches, on a COMBINE and on a NEW followed by a COMBINE."""

    async def body(self):
        memory = self.env.memory
        establish = self.noisy_decode("n192_r12", 1.5, rv=0, slot=9)
        await self.post(0, [establish])
        await self.wait_for_completions()

        # a COMBINE whose fetch fails leaves the slot untouched, the next COMBINE shows it
        broken = self.noisy_decode("n192_r12", 1.5, rv=1, slot=9, combine=1)
        middle = broken[0].in_addr + broken[0].e_bits // 2
        memory.read_errors.append((middle, middle + 1))
        follow = self.noisy_decode("n192_r12", 1.5, rv=2, slot=9, combine=1)
        other = self.noisy_decode("n192_r12", 3.0, rv=0, slot=10)
        await self.post(0, [broken, follow])
        await self.post(1, [other])
        await self.wait_for_completions()

        # a NEW whose fetch fails clears the valid bit, so the COMBINE behind it acts as NEW
        new = self.noisy_decode("n192_r12", 1.5, rv=0, slot=9)
        middle = new[0].in_addr + new[0].e_bits // 2
        memory.read_errors.append((middle - 16, middle + 16))
        combine = self.noisy_decode("n192_r12", 1.5, rv=3, slot=9, combine=1)
        later = self.noisy_decode("n192_r12", CLEAN_EBN0, rv=1, slot=11)
        await self.post(0, [new, combine, later])
        await self.wait_for_completions()

        # a write error on the output
        failing = self.noisy_decode("n192_r12", CLEAN_EBN0, rv=0, slot=12)
        memory.write_errors.append((failing[0].out_addr + 4, failing[0].out_addr + 5))
        await self.post(2, [failing, self.noisy_decode("n192_r12", CLEAN_EBN0, rv=0, slot=13)])
        await self.wait_for_completions()
        valid = await self.read(job.SLOT_VALID)
        expected = self.env.model.harq.valid_mask()
        assert valid == expected, f"SLOT_VALID {valid:#010x}, expected {expected:#010x}"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class AbortTest(KlBaseTest):
    """Aborts during decoding, of a NEW and a COMBINE waiting for their slot, and with an unknown tag."""

    slow_cycles = 6000

    def slow_decode(self, **fields):
        code = codes.load("n192_r12")
        data = non_converging_llrs(code, 0, code.buf_len, 30, self.env.model.cnp_offset, self.rng)
        return self.decode_descriptor(code, data, iter_limit=30, **fields)

    async def abort_while_decoding(self, item, ring):
        desc = item[0]
        jobs = await self.post(ring, [item], expect=False)
        await self.wait_read_done(desc.in_addr, desc.e_bits)
        await ClockCycles(self.env.dut.clk, 1500)
        await AbortSeq(self.env, desc.tag).run()
        self.expect_run(jobs, job.ABORT_DECODING)

    async def body(self):
        # abort during decoding, a NEW and then a COMBINE on top of a valid slot
        await self.abort_while_decoding(self.slow_decode(slot=3), 0)
        await self.wait_for_completions()
        await self.abort_while_decoding(self.slow_decode(slot=3, combine=1), 0)
        await self.wait_for_completions()

        # a NEW waits for its slot behind a slow fetch, is aborted, and the COMBINE behind it acts as NEW
        holder = self.noisy_decode("n192_r12", 1.5, slot=4)
        self.env.memory.slow_regions.append((holder[0].in_addr, holder[0].in_addr + holder[0].e_bits, self.slow_cycles))
        waiting = self.noisy_decode("n192_r12", 1.5, rv=1, slot=4)
        combine = self.noisy_decode("n192_r12", 1.5, rv=2, slot=4, combine=1)
        jobs = await self.post(1, [holder, waiting, combine], expect=False)
        await self.wait_ring_tail(1, jobs[1].submission.index)
        await AbortSeq(self.env, waiting[0].tag).run()
        self.expect_run(jobs[:1])
        self.expect_run(jobs[1:2], job.ABORT_QUEUED)
        self.expect_run(jobs[2:])
        await self.wait_for_completions()

        # the same with a COMBINE that waits: COMBINED stays 0 and the slot keeps its contents
        holder = self.noisy_decode("n192_r12", 1.5, rv=3, slot=4, combine=1)
        self.env.memory.slow_regions.append((holder[0].in_addr, holder[0].in_addr + holder[0].e_bits, self.slow_cycles))
        waiting = self.noisy_decode("n192_r12", 1.5, rv=0, slot=4, combine=1)
        after = self.noisy_decode("n192_r12", 1.5, rv=1, slot=4, combine=1)
        jobs = await self.post(1, [holder, waiting, after], expect=False)
        await self.wait_ring_tail(1, jobs[1].submission.index)
        await AbortSeq(self.env, waiting[0].tag).run()
        await AbortSeq(self.env, 0xFFFF).run()
        self.expect_run(jobs[:1])
        self.expect_run(jobs[1:2], job.ABORT_QUEUED)
        self.expect_run(jobs[2:])
        await self.wait_for_completions()
        valid = await self.read(job.SLOT_VALID)
        assert valid == self.env.model.harq.valid_mask(), f"SLOT_VALID {valid:#010x}"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class CompletionOrderTest(KlBaseTest):
    """Write responses held for 200 cycles: CPL_HEAD, the interrupt and IDLE must wait for them."""

    write_response_delay = 200

    async def configure(self):
        await super().configure()
        await self.write(job.IRQ_ENABLE, job.IRQ_CPL)

    async def body(self):
        env = self.env
        checker = env.checker.checker
        items = [self.noisy_decode("n192_r12", CLEAN_EBN0, rv=number % 4, slot=number) for number in range(6)]
        await self.post(0, items[:3])
        await self.post(3, items[3:])

        idle_while_busy = 0
        polls = 0
        while len(env.scoreboard.records) < env.scoreboard.expected_count and polls < 5000:
            sequence = await ReadSeq(env, job.STATUS).run()
            polls += 1
            if sequence.item.result & 1 and checker.last_quiet_cycle < sequence.item.start_cycle:
                idle_while_busy += 1
                self.logger.error(f"STATUS.IDLE read 1 at cycle {sequence.item.end_cycle} with AXI bursts outstanding")
            await self.clear_irq()
            await self.drain()
        assert idle_while_busy == 0, f"IDLE was 1 in {idle_while_busy} reads while bursts were outstanding"

        previous = 0
        for cycle, responses in env.irq_rises:
            assert responses > previous, f"irq rose at cycle {cycle} with no new completion write response"
            previous = responses


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class DescriptorErrorTest(KlBaseTest):
    """A descriptor read error completes DESC_ERR, raises the interrupt and disables the ring."""

    async def body(self):
        state = self.env.software.rings[2]
        bad_index = state.head + 1
        bad_address = state.base + job.DESC_BYTES * bad_index
        self.env.memory.read_errors.append((bad_address, bad_address + job.DESC_BYTES))
        items = [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=number) for number in range(4)]
        jobs = await self.post(2, items, expect=False)
        self.expect_run(jobs[:1])
        jobs[1].submission.desc_error = True
        self.expect_run(jobs[1:2])
        await self.wait_for_completions()

        ctrl = await self.read(job.RING_CTRL + 2 * job.RING_STRIDE)
        assert ctrl & 1 == 0, "ring 2 still enabled after a descriptor read error"
        await ClockCycles(self.env.dut.clk, 1500)
        await self.drain()
        assert len(self.env.scoreboard.records) == 2, "descriptors behind the error ran with the ring disabled"
        assert self.irq_seen & job.IRQ_DESC_ERR, "IRQ_STATUS.DESC_ERR not set by the descriptor read error"

        self.env.memory.read_errors.clear()
        await self.write(job.RING_CTRL + 2 * job.RING_STRIDE, 1)
        self.expect_run(jobs[2:])


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class FlushTest(KlBaseTest):
    """Flush of a disabled ring, and of a ring whose head waits for a HARQ slot."""

    async def body(self):
        # disabled ring: nothing has been read, so everything is flushed
        await self.setup_ring(3, enable=False)
        items = [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=20 + number) for number in range(3)]
        await self.post(3, items, flushed=True)
        await FlushSeq(self.env, 1 << 3).run()
        await self.wait_for_completions()
        tail = await self.read(job.RING_TAIL + 3 * job.RING_STRIDE)
        assert tail == self.env.software.rings[3].head, f"RING_TAIL {tail} after the flush"

        # ring 1 waits at its head for slot 6, held by a slow fetch on ring 0
        holder = self.noisy_decode("n192_r12", CLEAN_EBN0, slot=6)
        self.env.memory.slow_regions.append((holder[0].in_addr, holder[0].in_addr + holder[0].e_bits, 5000))
        await self.post(0, [holder])
        head = self.noisy_decode("n192_r12", CLEAN_EBN0, slot=6, combine=1)
        behind = [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=30 + number) for number in range(2)]
        await ClockCycles(self.env.dut.clk, 300)
        jobs = await self.post(1, [head], expect=False)
        await self.wait_ring_tail(1, jobs[0].submission.index)
        flushed = await self.post(1, behind, expect=False, flushed=True)
        await FlushSeq(self.env, 1 << 1).run()
        self.expect_run(jobs + flushed)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class CompletionRingTest(KlBaseTest):
    """A full completion ring stalls completions without losing any, and so does a disabled one."""

    cpl_size_log2 = 2

    async def body(self):
        items = [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=number) for number in range(8)]
        await self.post(0, items)
        await ClockCycles(self.env.dut.clk, 12000)
        head = await self.read(job.CPL_HEAD)
        assert head == 3, f"CPL_HEAD {head} with a 4-entry ring that software has not drained"
        await self.wait_for_completions()

        await self.write(job.CPL_CTRL, 0)
        more = [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=10 + number) for number in range(3)]
        await self.post(1, more)
        await ClockCycles(self.env.dut.clk, 8000)
        head = await self.read(job.CPL_HEAD)
        assert head == self.env.software.cpl_tail, "records written while the completion ring was disabled"
        await self.write(job.CPL_CTRL, 1)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class BadDescriptorTest(KlBaseTest):
    """BAD_DESC and BAD_CODE among good jobs, and a code invalidated while in use."""

    async def body(self):
        code = codes.load("n192_r12")
        good = [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=number) for number in range(3)]
        bad = []
        for fields in (dict(op=2, combine=1), dict(op=3), dict(iter_limit=31), dict(e_bits=0), dict(e_bits=9217), dict(code=7)):
            desc, canary = self.noisy_decode("n192_r12", CLEAN_EBN0, slot=15)
            for name, value in fields.items():
                setattr(desc, name, value)
            bad.append((desc, canary))
        encode_bad = self.encode_descriptor(code, self.rng.integers(0, 64, size=code.info_symbols), 0, 100)
        encode_bad[0].code = 9
        await self.post(0, [good[0]] + bad[:3] + [good[1]] + bad[3:] + [encode_bad, good[2]])
        await self.wait_for_completions()

        # INVALIDATE: new descriptors get BAD_CODE, the entry reads BUSY until idle and then not valid
        await self.write(job.CODE_SEL, 0)
        await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        self.env.model.table.invalidate(0)
        assert not (await self.read(job.CODE_VALID)) & 1
        await self.post(1, [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=16)])


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class ResetTest(KlBaseTest):
    """Reset in mid-traffic with the memory reset too, an access in the first cycle after it, and a clean restart."""

    async def body(self):
        env = self.env
        dut = env.dut
        items = [self.noisy_decode("n192_r12", 1.5, slot=number) for number in range(6)]
        await self.post(0, items[:3], expect=False)
        await self.post(2, items[3:], expect=False)
        await ClockCycles(dut.clk, int(self.rng.integers(600, 2500)))

        # the register port is idle here, so the read below is the only access
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await RisingEdge(dut.clk)
        read = cocotb.start_soon(env.axil.read(job.ID, 4))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        response = await read
        assert int.from_bytes(response.data, "little") == job.ID_VALUE, "ID read in the first cycle after reset"

        env.software = type(env.software)()
        env.model.harq = type(env.model.harq)()
        env.model.table = job.CodeTable()
        env.scoreboard.records.clear()
        model = job.Registers()
        for address in sorted(model.values):
            seen = await self.read(address)
            expected = model.read(address) | (STATUS_HIST_BUSY if address == job.STATUS else 0)
            assert seen == expected, f"after reset {address:#05x} reads {seen:#x}, expected {expected:#x}"

        await self.configure()
        items = [self.noisy_decode("n192_r12", CLEAN_EBN0, rv=number, slot=number) for number in range(4)]
        await self.post(1, items)


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class ThroughputTest(KlBaseTest):
    """Back-to-back n192_r12 frames at 6 iterations with a 200-cycle read latency."""

    backpressure = 0.0
    read_latency = 200
    frames = 24
    ring_size_log2 = 6
    cpl_size_log2 = 7

    async def body(self):
        per_frame = await self.stream_throughput(codes.load("n192_r12"))
        self.logger.info(f"throughput: {per_frame:.0f} cycles per frame at 6 iterations (target {THROUGHPUT_TARGET})")
        assert per_frame <= THROUGHPUT_TARGET, f"{per_frame:.0f} cycles per frame, target {THROUGHPUT_TARGET}"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class DecodeCornerTest(KlBaseTest):
    """Row weight 12 then 3 on punctured and shortened codes, first-iteration and 30-iteration frames, fetch errors."""

    code_names = ("n192_r12", "n384_r56", "n384_r13")

    async def body(self):
        memory = self.env.memory
        code = codes.load("n192_r12")

        # row weight 12 then 3, both codes with punctured and shortened symbols
        await self.post(0, [self.noisy_decode("n384_r56", 4.0, slot=0, iter_limit=3),
                            self.noisy_decode("n384_r13", 3.0, rv=1, slot=1, iter_limit=3)])
        await self.wait_for_completions()

        # a noise-free frame stops after iteration 1, a hopeless one runs to the limit of 30
        _, word, _ = frame(code, 0, code.buf_len, CLEAN_EBN0, self.rng)
        clean = llr_bytes(noise_free_llrs(sent_bits(code, 0, code.buf_len, word)), self.rng)
        hopeless = non_converging_llrs(code, 1, code.buf_len, job.MAX_ITER, self.env.model.cnp_offset, self.rng)
        await self.post(1, [self.decode_descriptor(code, clean, slot=2, iter_limit=1),
                            self.decode_descriptor(code, hopeless, rv=1, slot=3, iter_limit=job.MAX_ITER)])

        # SLVERR mid-fetch on a NEW, so the COMBINE behind it acts as NEW, then DECERR mid-fetch on a COMBINE
        new = self.noisy_decode("n192_r12", 2.0, rv=0, slot=4)
        self.read_error(new[0])
        combine = self.noisy_decode("n192_r12", 2.0, rv=2, slot=4, combine=1)
        broken = self.noisy_decode("n192_r12", 2.0, rv=1, slot=4, combine=1)
        self.read_error(broken[0], "decerr")
        last = self.noisy_decode("n192_r12", 2.0, rv=3, slot=4, combine=1)
        await self.post(2, [new, combine, broken, last])

        # a write error on the output
        failing = self.noisy_decode("n192_r12", CLEAN_EBN0, slot=5)
        memory.write_errors.append((failing[0].out_addr + 4, failing[0].out_addr + 5))
        await self.post(3, [failing])
        await self.wait_for_completions()

        valid = await self.read(job.SLOT_VALID)
        expected = self.env.model.harq.valid_mask()
        assert valid == expected, f"SLOT_VALID {valid:#010x}, expected {expected:#010x}"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class QueueCornerTest(KlBaseTest):
    """A full completion ring, strict ring priority, a flush and a descriptor read error."""

    cpl_size_log2 = 2

    def bad_descriptor(self, **fields):
        desc, canary = self.noisy_decode("n192_r12", CLEAN_EBN0, slot=0)
        for name, value in fields.items():
            setattr(desc, name, value)
        return desc, canary

    async def body(self):
        env = self.env

        # five records that need no data, against a 4-entry completion ring that nobody drains
        bad = [self.bad_descriptor(op=3), self.bad_descriptor(iter_limit=31), self.bad_descriptor(e_bits=0),
               self.bad_descriptor(code=7), self.bad_descriptor(op=job.ENCODE, code=9)]
        await self.post(0, bad)
        await ClockCycles(env.dut.clk, 600)
        head = await self.read(job.CPL_HEAD)
        assert head == 3, f"CPL_HEAD {head} with a 4-entry ring that software has not drained"
        await self.wait_for_completions()

        # ring 3 fills the block while completions are held, then rings 2, 1 and 0 post one job each
        await self.write(job.CPL_CTRL, 0)
        low = [self.noisy_decode("n192_r12", CLEAN_EBN0, rv=number % 4, slot=number, iter_limit=2)
               for number in range(12)]
        await self.post(3, low)
        await ClockCycles(env.dut.clk, 3000)
        for ring in (2, 1, 0):
            await self.post(ring, [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=16 + ring, iter_limit=2)])
            await ClockCycles(env.dut.clk, 50)
        waiting = [(ring, trace.index) for ring in range(job.RINGS) for trace in env.monitor.pending[ring]]
        rings = sorted({ring for ring, _ in waiting})
        assert len(rings) > 1 and rings[-1] == 3, f"only rings {rings} wait while completions are held"
        await self.write(job.CPL_CTRL, 1)
        await self.wait_for_completions()
        order = [entry for entry in env.monitor.read_order if entry in waiting]
        assert order == sorted(waiting), f"descriptors waiting together were read as {order}, not by ring priority"

        # a disabled ring flushed: every descriptor completes FLUSHED
        await self.setup_ring(3, enable=False)
        items = [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=20 + number) for number in range(2)]
        await self.post(3, items, flushed=True)
        await FlushSeq(env, 1 << 3).run()
        await self.wait_for_completions()

        # a descriptor read error disables its ring until software enables it again
        state = env.software.rings[2]
        bad_address = state.base + job.DESC_BYTES * ((state.head + 1) % (1 << state.size_log2))
        env.memory.read_errors.append((bad_address, bad_address + job.DESC_BYTES))
        items = [self.noisy_decode("n192_r12", CLEAN_EBN0, slot=24 + number) for number in range(3)]
        jobs = await self.post(2, items, expect=False)
        self.expect_run(jobs[:1])
        jobs[1].submission.desc_error = True
        self.expect_run(jobs[1:2])
        await self.wait_for_completions()
        assert self.irq_seen & job.IRQ_DESC_ERR, "IRQ_STATUS.DESC_ERR not set by the descriptor read error"
        env.memory.read_errors.clear()
        await self.write(job.RING_CTRL + 2 * job.RING_STRIDE, 1)
        self.expect_run(jobs[2:])


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class AbortPhaseTest(KlBaseTest):
    """Aborts while decoding, during the fetch, while waiting for the slot and during unload."""

    late_cycles = 3000
    decode_cycles = 1500

    async def abort_decoding(self, slot):
        """Aborts a frame that would run 30 iterations, a set time after its LLRs have arrived."""
        env = self.env
        code = codes.load("n192_r12")
        data = non_converging_llrs(code, 0, code.buf_len, job.MAX_ITER, env.model.cnp_offset, self.rng)
        busy = self.decode_descriptor(code, data, slot=slot, iter_limit=job.MAX_ITER)
        jobs = await self.post(0, [busy], expect=False)
        await self.wait_read_done(busy[0].in_addr, busy[0].e_bits)
        await ClockCycles(env.dut.clk, self.decode_cycles)
        await AbortSeq(env, busy[0].tag).run()
        self.expect_run(jobs, job.ABORT_DECODING)
        await self.wait_for_completions()

    async def body(self):
        env = self.env
        memory = env.memory

        await self.abort_decoding(slot=1)

        # during the fetch of a NEW on the now valid slot: the second half of its LLRs comes late,
        # the slot loses its valid bit, and the COMBINE behind acts as NEW
        fetching = self.noisy_decode("n192_r12", 2.0, slot=1)
        desc = fetching[0]
        memory.slow_regions.append((desc.in_addr + desc.e_bits // 2, desc.in_addr + desc.e_bits, self.late_cycles))
        behind = self.noisy_decode("n192_r12", 2.0, rv=2, slot=1, combine=1)
        jobs = await self.post(1, [fetching, behind], expect=False)
        await self.wait_read_done(desc.in_addr, 1)
        await AbortSeq(env, desc.tag).run()
        self.expect_run(jobs[:1], job.ABORT_FETCH)
        self.expect_run(jobs[1:])
        await self.wait_for_completions()

        # while waiting for the slot that a slow fetch holds
        holder = self.noisy_decode("n192_r12", 2.0, slot=4)
        memory.slow_regions.append((holder[0].in_addr, holder[0].in_addr + holder[0].e_bits, self.late_cycles))
        waiting = self.noisy_decode("n192_r12", 2.0, rv=1, slot=4)
        after = self.noisy_decode("n192_r12", 2.0, rv=2, slot=4, combine=1)
        jobs = await self.post(2, [holder, waiting, after], expect=False)
        await self.wait_ring_tail(2, jobs[1].submission.index)
        await AbortSeq(env, waiting[0].tag).run()
        self.expect_run(jobs[:1])
        self.expect_run(jobs[1:2], job.ABORT_QUEUED)
        self.expect_run(jobs[2:])
        await self.wait_for_completions()

        # during unload: the output write's response is held, so the abort lands before the record
        memory.write_response_delay = 400
        unloading = self.noisy_decode("n192_r12", CLEAN_EBN0, slot=6)
        jobs = await self.post(3, [unloading], expect=False)
        await self.wait_write_start(1, unloading[0].out_addr)
        await AbortSeq(env, unloading[0].tag).run()
        await AbortSeq(env, 0xFFFF).run()
        self.expect_run(jobs)
        await self.wait_for_completions()
        memory.write_response_delay = 0

        valid = await self.read(job.SLOT_VALID)
        expected = env.model.harq.valid_mask()
        assert valid == expected, f"SLOT_VALID {valid:#010x}, expected {expected:#010x}"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class AbortEarlyDecodingTest(AbortPhaseTest):
    """An abort 400 cycles after the LLRs arrive, early in decoding, and one more frame after it."""

    decode_cycles = 400

    async def body(self):
        await self.abort_decoding(slot=1)
        await ClockCycles(self.env.dut.clk, 600)
        await self.post(0, [self.noisy_decode("n192_r12", 2.0, slot=2, iter_limit=4)])


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class RaceCornerTest(KlBaseTest):
    """SLOT_INVALIDATE while a job holds the slot, and an abort of an encode job that is writing its output."""

    async def body(self):
        env = self.env
        memory = env.memory
        code = codes.load("n192_r12")

        # the invalidate waits until the NEW releases its slot, so the COMBINE behind it acts as NEW
        await self.post(0, [self.noisy_decode("n192_r12", 2.0, slot=8)])
        await self.wait_for_completions()
        holder = self.noisy_decode("n192_r12", 2.0, rv=1, slot=8)
        memory.slow_regions.append((holder[0].in_addr, holder[0].in_addr + holder[0].e_bits, 2000))
        combine = self.noisy_decode("n192_r12", 2.0, rv=2, slot=8, combine=1)
        jobs = await self.post(0, [holder, combine], expect=False)
        await self.wait_ring_tail(0, jobs[0].submission.index)
        await self.write(job.SLOT_INVALIDATE, 8)
        valid = await self.read(job.SLOT_VALID)
        assert valid >> 8 & 1, f"SLOT_INVALIDATE cleared slot 8 while a job held it, SLOT_VALID {valid:#010x}"
        self.expect_run(jobs[:1])
        env.model.harq.invalidate(8)
        self.expect_run(jobs[1:])
        await self.wait_for_completions()

        # an abort that reaches an encode job while it writes its output has no effect
        memory.write_response_delay = 300
        desc, canary = self.encode_descriptor(code, self.rng.integers(0, 64, size=code.info_symbols), 1, 1500)
        jobs = await self.post(1, [(desc, canary)], expect=False)
        await self.wait_write_start(2, desc.out_addr)
        await AbortSeq(env, desc.tag).run()
        self.expect_run(jobs)
        await self.wait_for_completions()
        memory.write_response_delay = 0

        valid = await self.read(job.SLOT_VALID)
        expected = env.model.harq.valid_mask()
        assert valid == expected, f"SLOT_VALID {valid:#010x}, expected {expected:#010x}"
