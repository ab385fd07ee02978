"""Top-level tests of codes with column weight 3, each a pyuvm test class."""

import os
import zlib

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from cover import row_weights
from klmodel import code as codes
from klmodel import channel, decoder, job, ratematch
from klmodel.job import entry_address
from sequences import AbortSeq, ProgramCodeSeq, wait_not_busy
from stimulus import awgn_llrs, frame, llr_bytes, noise_free_llrs, sent_bits
from top_tests import STATUS_HIST_BUSY, TIMEOUT_US, KlBaseTest, acceptance_frames, non_converging_llrs

W3_CODES = ("w3_n192_r12", "w3_n384_r13", "w3_mixed_rw12", "w3_c1", "w3_z64")
THROUGHPUT_CODES = ("w3_n192_r12", "w3_c1")

# Eb/N0 points of each code, from its first frame errors to nearly none
EBN0_POINTS = {
    "n192_r12": (1.0, 1.5, 2.0, 3.0),
    "n384_r13": (1.5, 2.0, 2.5, 3.5),
    "n384_r56": (3.0, 3.5, 4.0, 5.0),
    "w3_n192_r12": (1.5, 2.0, 2.5, 3.0),
    "w3_n384_r13": (1.5, 2.0, 2.5, 3.0),
    "w3_mixed_rw12": (2.5, 3.0, 3.5, 4.5),
    "w3_c1": (2.5, 3.0, 3.5, 4.0),
    "w3_z64": (1.5, 2.0, 2.5, 3.0),
}

# release 1.0 register map, which the new registers must leave in place
RELEASE_1_0_MAP = {
    "ID": 0x000, "STATUS": 0x004, "DEF_ITER": 0x008, "CNP_OFFSET": 0x00C, "IRQ_STATUS": 0x010,
    "IRQ_ENABLE": 0x014, "IRQ_COALESCE": 0x018, "ABORT": 0x01C, "FLUSH": 0x020, "SLOT_INVALIDATE": 0x024,
    "SLOT_VALID": 0x028, "CODE_VALID": 0x02C, "CODE_SEL": 0x040, "CODE_DIM": 0x044, "CODE_RM": 0x048,
    "CODE_K0_01": 0x04C, "CODE_K0_23": 0x050, "CODE_CTRL": 0x054, "CODE_STATUS": 0x058, "CODE_ENTRY": 0x100,
    "RING_BASE_LO": 0x200, "RING_BASE_HI": 0x204, "RING_SIZE": 0x208, "RING_HEAD": 0x20C, "RING_TAIL": 0x210,
    "RING_CTRL": 0x214, "CPL_BASE_LO": 0x280, "CPL_BASE_HI": 0x284, "CPL_SIZE": 0x288, "CPL_HEAD": 0x28C,
    "CPL_TAIL": 0x290, "CPL_CTRL": 0x294,
}
ID_VALUE = job.ID_VALUE
CODE_COUNT = 0x05C
COUNT_MASK = 0x7F
TABLE_ENTRIES = 72
# registers whose write starts or stops something, left out of the read-back sweep
SIDE_EFFECTS = ("CODE_CTRL", "ABORT", "FLUSH", "SLOT_INVALIDATE", "RING_CTRL", "CPL_CTRL")
UNDEFINED = (0x068, 0x0FC, 0x1C0, 0x1FC, 0x2FC, 0x360, 0x7FC)
TABLE_CLEAR_CYCLES = 1152
CLEAR_WORD = 0x2A15_0C03


def model_outcome(code, rv, data, iter_limit, offset):
    staging = ratematch.rx(code, rv, data)
    _, used, weight = decoder.decode(code, ratematch.to_soft(code, staging), iter_limit, offset)
    return int(used[0]), int(weight[0])


def chosen_llrs(code, rv, e_bits, ebn0_db, iter_limit, offset, rng, wanted, tries=200):
    """LLR bytes of a frame whose model decode (iterations, weight) passes wanted."""
    for _ in range(tries):
        _, _, data = frame(code, rv, e_bits, ebn0_db, rng)
        if wanted(*model_outcome(code, rv, data, iter_limit, offset)):
            return data
    raise AssertionError(f"no {code.name} frame at {ebn0_db} dB gives the wanted outcome in {tries} tries")


def clean_llrs(code, rv, rng):
    _, word, _ = frame(code, rv, code.buf_len, 5.0, rng)
    return llr_bytes(noise_free_llrs(sent_bits(code, rv, code.buf_len, word)), rng)


def column_weights(code):
    return np.bincount([col for _, col, _, _ in code.entries], minlength=code.nb)


class Weight3BaseTest(KlBaseTest):
    code_names = ("w3_n192_r12",)

    def build_phase(self):
        super().build_phase()
        self.next_slot = 0

    def slot(self):
        number = self.next_slot
        self.next_slot += 1
        return number % 32

    def w3_decode(self, name, ebn0, **fields):
        if "slot" not in fields:
            fields["slot"] = self.slot()
        return self.noisy_decode(name, ebn0, **fields)

    def outcomes(self):
        return [item.results[0].record for jobs, _ in self.env.scoreboard.groups for item in jobs
                if item.submission.descriptor.op == job.DECODE]


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class Weight3DecodeSweepTest(Weight3BaseTest):
    """Frames of every weight-3 code at two Eb/N0 points each, spread over the four rings."""

    code_names = W3_CODES

    async def body(self):
        items = {ring: [] for ring in range(job.RINGS)}
        number = 0
        for name in self.code_names:
            code = codes.load(name)
            for ebn0 in EBN0_POINTS[name][1::2]:
                rv = int(self.rng.integers(4))
                iter_limit = int(self.rng.choice([2, 3]))
                e_bits = code.buf_len if number % 2 else int(self.rng.integers(code.buf_len // 2, 2 * code.buf_len))
                items[number % 4].append(self.w3_decode(name, ebn0, rv=rv, e_bits=e_bits, iter_limit=iter_limit))
                number += 1

        # erasures in punctured and shortened weight-3 columns: half the buffer sent noise-free, then no LLRs at all
        half = codes.load("w3_n384_r13")
        _, word, _ = frame(half, 1, half.buf_len // 2, 5.0, self.rng)
        erased = llr_bytes(noise_free_llrs(sent_bits(half, 1, half.buf_len // 2, word)), self.rng)
        assert model_outcome(half, 1, erased, 3, self.env.model.cnp_offset)[1] == 0, "erased frame not recovered"
        blank = codes.load("w3_z64")
        zeros = llr_bytes(np.zeros(blank.buf_len, dtype=np.int64), self.rng)
        for code, data in ((half, erased), (blank, zeros)):
            weights = column_weights(code)
            assert code.punct and code.shorten and weights[0] == 3 and weights[(code.k - 1) // code.z] == 3, (
                f"{code.name} has no punctured and shortened columns of weight 3")
            items[number % 4].append(self.decode_descriptor(code, data, rv=1, slot=self.slot(), iter_limit=3))
            number += 1

        for ring, ring_items in items.items():
            await self.post(ring, ring_items)

        records = self.outcomes()
        assert any(record.iterations > 1 for record in records), "no swept frame needs a second iteration"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class Weight3EncodeTest(Weight3BaseTest):
    """Encode jobs on every weight-3 code, galois on the sent codewords, then a noise-free decode of each."""

    code_names = W3_CODES

    async def body(self):
        jobs = []
        for number, name in enumerate(self.code_names):
            code = codes.load(name)
            assert np.any(column_weights(code)[: code.nb - code.mb] == 3), f"{name} has no column of weight 3"
            full_rv = number % 4
            short_rv = (number + 1 + int(self.rng.integers(3))) % 4
            for rv, e_bits in ((full_rv, code.buf_len + int(self.rng.integers(0, 200))),
                               (short_rv, int(self.rng.integers(1, code.buf_len)))):
                info = self.rng.integers(0, 64, size=code.info_symbols)
                desc, canary = self.encode_descriptor(code, info, rv, e_bits)
                jobs += [(info, item) for item in await self.post(rv, [(desc, canary)])]
        await self.wait_for_completions()

        posted = await self.decode_sent_codewords(jobs)
        assert len(posted) == len(self.code_names), f"{len(posted)} full-length encodes for {len(self.code_names)} codes"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class Weight3InterleaveTest(Weight3BaseTest):
    """Weight-2 and weight-3 frames sharing the decoder, alternating back to back, and row weight 12 then 3."""

    code_names = ("n192_r12", "w3_n192_r12", "w3_mixed_rw12", "n384_r13", "w3_n384_r13")

    async def body(self):
        # alternating column weights on one ring, so the two decoder slots hold one of each
        items = []
        for number in range(4):
            name = ("n192_r12", "w3_n192_r12")[number % 2]
            items.append(self.w3_decode(name, EBN0_POINTS[name][1], rv=number, iter_limit=4 + number % 2))
        await self.post(0, items)
        await self.wait_for_completions()

        # row weight 12 then row weight 3, of either column weight
        heavy = codes.load("w3_mixed_rw12")
        assert row_weights(heavy)[1] == 12, "w3_mixed_rw12 has no row of weight 12"
        light = [name for name in ("n384_r13", "w3_n384_r13") if row_weights(codes.load(name))[0] == 3]
        assert light, "no test code with a row of weight 3"
        before = self.env.cover.counts["row_weight_12_then_3"]
        sequence = []
        for name in light:
            sequence += [("w3_mixed_rw12", EBN0_POINTS["w3_mixed_rw12"][2]), (name, EBN0_POINTS[name][2])]
        await self.post(3, [self.w3_decode(name, ebn0, rv=1, iter_limit=2) for name, ebn0 in sequence])
        await self.wait_for_completions()
        hits = self.env.cover.counts["row_weight_12_then_3"] - before
        assert hits >= len(light), f"row weight 12 then 3 seen {hits} times in fetch order, posted {len(light)}"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class Weight3SyndromeGuardTest(Weight3BaseTest):
    """The code whose rows 0 and 5 share only a parity column, alone and beside weight-2 frames."""

    code_names = ("w3_c1", "n192_r12", "n384_r56")

    async def body(self):
        code = codes.load("w3_c1")
        offset = self.env.model.cnp_offset
        ebn0 = EBN0_POINTS["w3_c1"][1]

        def converges_second(used, weight):
            return weight == 0 and used == 2

        # alone: one frame in the decoder at a time, so nothing hides the next iteration's start
        frames = [
            (clean_llrs(code, 0, self.rng), 4),
            (chosen_llrs(code, 1, code.buf_len, EBN0_POINTS["w3_c1"][2], 4, offset, self.rng, converges_second), 4),
            (non_converging_llrs(code, 2, code.buf_len, 2, offset, self.rng, ebn0_db=ebn0 - 1.0), 2),
        ]
        for number, (data, iter_limit) in enumerate(frames):
            await self.post(0, [self.decode_descriptor(code, data, rv=number, slot=self.slot(), iter_limit=iter_limit)])
            await self.wait_for_completions()

        # beside weight-2 frames of Z = 32 and Z = 16
        items = []
        for number, partner in enumerate(("n192_r12", "n384_r56")):
            data = chosen_llrs(code, number, code.buf_len, ebn0, 3, offset, self.rng, lambda used, weight: used >= 2)
            items.append(self.decode_descriptor(code, data, rv=number, slot=self.slot(), iter_limit=3))
            items.append(self.w3_decode(partner, EBN0_POINTS[partner][1], rv=number, iter_limit=3))
        await self.post(1, items)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class Weight3HarqAbortTest(Weight3BaseTest):
    """COMBINE on a weight-3 code, an abort while a weight-3 frame decodes, early stop beside a long frame."""

    code_names = ("w3_n192_r12", "w3_c1", "n192_r12")
    decode_cycles = 1500
    long_iterations = 6

    async def body(self):
        env = self.env
        code = codes.load("w3_n192_r12")
        offset = env.model.cnp_offset

        # NEW then two COMBINEs of one codeword on one slot, the last one short
        _, word, _ = frame(code, 0, code.buf_len, 1.0, self.rng)

        def version(rv, ebn0, e_bits=code.buf_len):
            bits = sent_bits(code, rv, e_bits, word)
            return llr_bytes(awgn_llrs(bits, ebn0, channel.rate(code, e_bits), self.rng), self.rng)

        harq = [self.decode_descriptor(code, version(0, 0.0), rv=0, slot=3, combine=0, iter_limit=3),
                self.decode_descriptor(code, version(2, 0.0), rv=2, slot=3, combine=1, iter_limit=3),
                self.decode_descriptor(code, version(1, 0.0, code.buf_len // 2), rv=1, slot=3, combine=1, iter_limit=3)]
        await self.post(0, harq)
        await self.wait_for_completions()

        # abort a weight-3 frame while it decodes beside a weight-2 one, then COMBINE onto its slot
        heavy = codes.load("w3_c1")
        data = non_converging_llrs(heavy, 0, heavy.buf_len, job.MAX_ITER, offset, self.rng, ebn0_db=1.0)
        busy = self.decode_descriptor(heavy, data, slot=5, iter_limit=job.MAX_ITER)
        beside = self.w3_decode("n192_r12", EBN0_POINTS["n192_r12"][1], rv=1, iter_limit=3)
        jobs = await self.post(1, [busy, beside], expect=False)
        await self.wait_read_done(busy[0].in_addr, busy[0].e_bits)
        await ClockCycles(env.dut.clk, self.decode_cycles)
        await AbortSeq(env, busy[0].tag).run()
        self.expect_run(jobs[:1], job.ABORT_DECODING)
        self.expect_run(jobs[1:])
        await self.wait_for_completions()
        follow = self.w3_decode("w3_c1", EBN0_POINTS["w3_c1"][3], rv=2, slot=5, combine=1, iter_limit=2)
        await self.post(1, [follow])
        await self.wait_for_completions()

        # early stop: short frames end in the middle of a long frame's iteration
        long_frame = non_converging_llrs(code, 0, code.buf_len, self.long_iterations, offset, self.rng)
        items = [self.decode_descriptor(code, long_frame, slot=self.slot(), iter_limit=self.long_iterations)]
        for rv in (1, 2, 3):
            data = chosen_llrs(code, rv, code.buf_len, EBN0_POINTS[code.name][3], 6, offset, self.rng,
                               lambda used, weight: weight == 0 and 2 <= used <= 3)
            items.append(self.decode_descriptor(code, data, rv=rv, slot=self.slot(), iter_limit=6))
        await self.post(2, items)
        await self.wait_for_completions()

        valid = await self.read(job.SLOT_VALID)
        expected = env.model.harq.valid_mask()
        assert valid == expected, f"SLOT_VALID {valid:#010x}, expected {expected:#010x}"


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class Weight3RegisterTest(Weight3BaseTest):
    """ID, the release 1.0 map, CODE_COUNT, entries 48 to 71 and the commit refusals of weight-3 codes."""

    backpressure = 0.3

    async def configure(self):
        pass

    async def body(self):
        await self.release_map()
        await self.code_count()
        await self.high_entries()
        await self.refusals()
        await self.table_clear()

    async def table_clear(self):
        # Reset again while code 6 holds 72 entries. Only the first entry access meets the clear, because
        # accesses are served in order, so the read goes straight to the AXI4-Lite master.
        await self.env.reset()
        start = self.env.cycles.now
        last = entry_address(TABLE_ENTRIES - 1)
        await self.write(job.CODE_SEL, 6)
        read = cocotb.start_soon(self.env.axil.read(entry_address(job.LOW_ENTRIES), 4))
        issued = self.env.cycles.now - start
        assert issued < TABLE_CLEAR_CYCLES, f"the entry accesses left {issued} cycles after reset, after the clear"
        await self.write(last, CLEAR_WORD)
        seen = int.from_bytes((await read).data, "little")
        assert seen == 0, f"entry 48 of code 6 reads {seen:#010x} during the clear after reset"

        for number in range(TABLE_ENTRIES):
            expected = CLEAR_WORD if entry_address(number) == last else 0
            seen = await self.read(entry_address(number))
            assert seen == expected, f"entry {number} of code 6 reads {seen:#010x}, expected {expected:#010x}"

    async def release_map(self):
        seen = await self.read(RELEASE_1_0_MAP["ID"])
        assert seen == ID_VALUE, f"ID reads {seen:#010x}, expected {ID_VALUE:#010x}"
        for name, address in RELEASE_1_0_MAP.items():
            assert getattr(job, name) == address, f"{name} is at {getattr(job, name):#05x} in the model"

        model = job.Registers()
        rings = [RELEASE_1_0_MAP[name] + job.RING_STRIDE * ring for ring in range(job.RINGS)
                 for name in ("RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_HEAD", "RING_TAIL", "RING_CTRL")]
        addresses = [address for name, address in RELEASE_1_0_MAP.items() if not name.startswith("RING_")] + rings
        for address in addresses + list(UNDEFINED):
            seen = await self.read(address)
            expected = model.read(address) | (STATUS_HIST_BUSY if address == job.STATUS else 0)
            assert seen == expected, f"reset value of {address:#05x} is {seen:#x}, expected {expected:#x}"

        skipped = {RELEASE_1_0_MAP[name] for name in SIDE_EFFECTS}
        skipped |= {RELEASE_1_0_MAP["RING_CTRL"] + job.RING_STRIDE * ring for ring in range(job.RINGS)}
        for address in addresses + list(UNDEFINED):
            if address in skipped or address == job.STATUS:
                continue
            for data in (0xFFFF_FFFF, int(self.rng.integers(1 << 32))):
                await self.write(address, data)
                model.write(address, data)
                seen = await self.read(address)
                assert seen == model.read(address), (
                    f"after writing {data:#x} to {address:#05x}: read {seen:#x}, expected {model.read(address):#x}")

    async def code_count(self):
        for select in (0, 3, 9):
            await self.write(job.CODE_SEL, select)
            assert await self.read(CODE_COUNT) == 0, f"CODE_COUNT of code {select} not 0 after reset"
        await self.write(job.CODE_SEL, 3)
        await self.write(CODE_COUNT, 0xFFFF_FFFF)
        assert await self.read(CODE_COUNT) == COUNT_MASK
        await self.write(CODE_COUNT, 0x0000_1200, strobe=0x2)
        assert await self.read(CODE_COUNT) == COUNT_MASK, "a write to byte 1 only changed CODE_COUNT"
        await self.write(CODE_COUNT, 15, strobe=0x1)
        await self.write(job.CODE_SEL, 9)
        await self.write(CODE_COUNT, 66)
        for select, count in ((3, 15), (9, 66), (0, 0)):
            await self.write(job.CODE_SEL, select)
            seen = await self.read(CODE_COUNT)
            assert seen == count, f"CODE_COUNT of code {select} reads {seen}, expected {count}"

        # writes are ignored while the code is valid
        code = codes.load("w3_n192_r12")
        sequence = await ProgramCodeSeq(self.env, 3, code).run()
        assert sequence.status == 1, f"w3_n192_r12 not accepted, CODE_STATUS {sequence.status:#x}"
        await self.write(CODE_COUNT, 20)
        assert await self.read(CODE_COUNT) == len(code.entries), "CODE_COUNT written while the code is valid"
        await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        await wait_not_busy(self)
        await self.write(CODE_COUNT, 20)
        assert await self.read(CODE_COUNT) == 20, "CODE_COUNT not writable after INVALIDATE"

    async def high_entries(self):
        words = {select: [int(word) & job.Registers.ENTRY_MASK for word in self.rng.integers(1, 1 << 32, TABLE_ENTRIES)]
                 for select in (5, 6)}
        for select, values in words.items():
            await self.write(job.CODE_SEL, select)
            for number, word in enumerate(values):
                await self.write(entry_address(number), word | ~job.Registers.ENTRY_MASK & 0xFFFF_FFFF)

        # the gaps beside the two windows hold nothing
        await self.write(0x1C0, 0xFFFF_FFFF)
        await self.write(0x360, 0xFFFF_FFFF)
        for select, values in words.items():
            await self.write(job.CODE_SEL, select)
            for number, word in enumerate(values):
                seen = await self.read(entry_address(number))
                assert seen == word, f"code {select} entry {number} reads {seen:#010x}, expected {word:#010x}"
            for address in (0x1C0, 0x1FC, 0x360):
                assert await self.read(address) == 0, f"{address:#05x} reads back a value"

        # byte strobes in the upper window
        await self.write(job.CODE_SEL, 6)
        for number, data, strobe in ((48, 0x0000_1200, 0x2), (60, 0xFFFF_FFFF, 0x4), (71, 0, 0xC)):
            expected = job.Registers.merge(words[6][number], data, strobe, job.Registers.ENTRY_MASK)
            await self.write(entry_address(number), data, strobe)
            seen = await self.read(entry_address(number))
            assert seen == expected, (
                f"entry {number} after writing {data:#010x} with strobe {strobe:#x}: {seen:#010x}, expected {expected:#010x}")

        # a committed code with more than 48 entries keeps them all
        code = codes.load("w3_mixed_rw12")
        entries = job.code_register_values(code)[4]
        assert len(entries) > 48, "w3_mixed_rw12 does not reach the upper entry window"
        sequence = await ProgramCodeSeq(self.env, 5, code).run()
        assert sequence.status == 1, f"w3_mixed_rw12 not accepted, CODE_STATUS {sequence.status:#x}"
        await self.write(entry_address(len(entries) - 1), 0)
        await self.write(entry_address(50), 0)
        for number, word in enumerate(entries):
            seen = await self.read(entry_address(number))
            assert seen == word, f"entry {number} of the valid code reads {seen:#010x}, expected {word:#010x}"

    async def refusals(self):
        slot = 10
        for name, intended, code, count in refused_codes():
            expected = self.model_reason(code, count)
            assert expected == intended, f"{name}: the model gives reason {expected}, the case was built for {intended}"
            await self.write(job.CODE_SEL, slot)
            sequence = await ProgramCodeSeq(self.env, slot, code, count=count).run()
            assert sequence.status == expected << 4, (
                f"{name}: CODE_STATUS {sequence.status:#x}, expected {expected << 4:#x}")

        # the same table entry then takes a good code
        sequence = await ProgramCodeSeq(self.env, slot, codes.load("w3_c1")).run()
        assert sequence.status == 1, f"w3_c1 refused after the bad codes, CODE_STATUS {sequence.status:#x}"

        # a CODE_COUNT of 2 nb written out is the same as 0
        code = codes.load("n192_r12")
        assert self.model_reason(code, 2 * code.nb) == codes.ACCEPTED
        sequence = await ProgramCodeSeq(self.env, slot + 1, code, count=2 * code.nb).run()
        assert sequence.status == 1, f"n192_r12 with CODE_COUNT 12 refused, CODE_STATUS {sequence.status:#x}"

    @staticmethod
    def model_reason(code, count):
        model = job.Registers()
        count = code.count if count is None else count
        dim, rm, k0_01, k0_23, entries = job.code_register_values(code)
        for address, value in ((job.CODE_DIM, dim), (job.CODE_RM, rm), (job.CODE_K0_01, k0_01),
                               (job.CODE_K0_23, k0_23), (CODE_COUNT, count)):
            model.write(address, value)
        for number, word in enumerate(entries):
            model.write(entry_address(number), word)
        model.write(job.CODE_CTRL, job.CODE_COMMIT)
        return model.read(job.CODE_STATUS) >> 4


def refused_codes():
    """Codes one edit away from good weight-3 codes, each with the reason it was built for."""
    small = codes.load("w3_n192_r12")
    large = codes.load("w3_c1")
    first_info = 0

    def edited(base, drop=(), add=()):
        entries = [entry for number, entry in enumerate(base.entries) if number not in drop] + list(add)
        data = {**base.to_dict(), "entries": sorted(entries), "name": None}
        data.pop("count", None)
        return codes.Code.from_dict(data)

    def column(base, col):
        return [number for number, entry in enumerate(base.entries) if entry[1] == col]

    def free_row(base, col):
        used = {entry[0] for entry in base.entries if entry[1] == col}
        weights = np.bincount([entry[0] for entry in base.entries], minlength=base.mb)
        return next(row for row in range(base.mb) if row not in used and weights[row] < 12)

    weight3 = next(col for col in range(large.nb - large.mb) if len(column(large, col)) == 3)
    heavy = edited(large, add=[(free_row(large, weight3), weight3, 1, 7)])

    parity = large.nb - large.mb
    parity_rows = {entry[0] for entry in large.entries if entry[1] == parity}
    extra_row = next(row for row in range(large.mb)
                     if row not in parity_rows and np.bincount([e[0] for e in large.entries])[row] < 12)
    parity3 = edited(large, add=[(extra_row, parity, 0, 9)])

    column0 = column(small, first_info)
    row, col, shift, coef = small.entries[column0[2]]
    moved = small.entries[column0[0]][0]
    same_row = edited(small, drop=[column0[2]], add=[(moved, col, (shift + 1) % small.z, coef)])

    # two rules broken at once, where the lower reason wins
    fourth = edited(small, add=[(row, col, (shift + 1) % small.z, coef)])
    crowded = codes.load("w3_mixed_rw12")
    full_row = next(row for row in range(crowded.mb) if len([e for e in crowded.entries if e[0] == row]) == 12)
    spare = next(col for col in range(crowded.nb - crowded.mb)
                 if len(column(crowded, col)) == 3 and full_row not in {e[0] for e in crowded.entries if e[1] == col})
    middle = codes.load("w3_n384_r13")
    spare_column = next(col for col in range(middle.nb - middle.mb) if len(column(middle, col)) == 3)
    parity_row = next(row for row in range(middle.mb)
                      if row not in {e[0] for e in middle.entries if e[1] == middle.nb - middle.mb})
    both = edited(middle, add=[(free_row(middle, spare_column), spare_column, 1, 7),
                               (parity_row, middle.nb - middle.mb, 0, 9)])

    # the commit reads on across the two entry windows, up to the last entry
    swapped = list(large.entries)
    swapped[47], swapped[48] = swapped[48], swapped[47]
    last_zero = list(large.entries)
    last_zero[-1] = last_zero[-1][:3] + (0,)

    def replaced(base, entries):
        return codes.Code.from_dict({**base.to_dict(), "entries": entries, "name": None})

    over = codes.load("bad_dimensions_count73")

    return [
        ("information column of weight 0", codes.COLUMN_WEIGHT, edited(small, drop=column0), None),
        ("information column of weight 1", codes.COLUMN_WEIGHT, edited(small, drop=column0[1:]), None),
        ("information column of weight 4", codes.COLUMN_WEIGHT, heavy, None),
        ("parity column of weight 3", codes.PARITY, parity3, None),
        ("weight-3 column twice in one block row", codes.SAME_ROW, same_row, None),
        ("entry count 73", codes.DIMENSIONS, small, 73),
        ("entry count 127", codes.DIMENSIONS, small, 127),
        ("entry count 72 with columns of weight 4", codes.COLUMN_WEIGHT, over, 72),
        ("CODE_COUNT 0 on a 15-entry code", codes.ROW_WEIGHT, small, 0),
        ("column of weight 4 twice in one block row", codes.SAME_ROW, fourth, None),
        ("column of weight 4 in a row of weight 13", codes.COLUMN_WEIGHT, edited(crowded, add=[(full_row, spare, 1, 7)]),
         None),
        ("column of weight 4 and a parity column of weight 3", codes.COLUMN_WEIGHT, both, None),
        ("entries 47 and 48 swapped", codes.ORDER, replaced(large, swapped), None),
        ("coefficient 0 in the last entry", codes.ENTRY, replaced(large, last_zero), None),
    ]


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class Weight3CodeRewriteTest(Weight3BaseTest):
    """A weight-3 code invalidated while a job decodes on it, then rewritten with a weight-2 code and CODE_COUNT 0."""

    busy_iterations = 3
    # the commit of a 1,152-position buffer into its slot takes about 120 cycles, so the job decodes by then
    invalidate_delay = 600

    async def body(self):
        code = codes.load("w3_n192_r12")
        entries = job.code_register_values(code)[4]
        index = await self.invalidate_under_job(code)

        # CODE_COUNT 0 reads 2 nb entries, so the entries left past them are never read
        weight2 = codes.load("n192_r12")
        assert weight2.count == 0 and len(entries) > 2 * weight2.nb
        await self.program(index, weight2)
        for number in range(2 * weight2.nb, len(entries)):
            seen = await self.read(entry_address(number))
            assert seen == entries[number], (
                f"entry {number} reads {seen:#010x} after the commit, expected {entries[number]:#010x}")
        await self.post(0, [self.w3_decode(weight2.name, EBN0_POINTS[weight2.name][3], slot=0, iter_limit=3)])

    async def invalidate_under_job(self, code):
        """Invalidates a code a set time after a job's LLRs have arrived and returns its table index once
        the job has completed."""
        env = self.env
        index = self.code_index[code.name]
        dim, _, _, _, entries = job.code_register_values(code)

        data = non_converging_llrs(code, 0, code.buf_len, self.busy_iterations, env.model.cnp_offset, self.rng)
        running = self.decode_descriptor(code, data, slot=0, iter_limit=self.busy_iterations)
        await self.post(0, [running])
        await self.wait_read_done(running[0].in_addr, running[0].e_bits)
        await ClockCycles(env.dut.clk, self.invalidate_delay)
        await self.write(job.CODE_SEL, index)
        await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        env.model.table.invalidate(index)
        self.logger.info(f"INVALIDATE of code {index} answered at cycle {env.cycles.now}, "
                         f"{self.invalidate_delay} cycles after the LLRs arrived")

        # read-only while the job uses it
        held = {job.CODE_DIM: dim, CODE_COUNT: len(entries), entry_address(0): entries[0],
                entry_address(len(entries) - 1): entries[-1], entry_address(60): 0}
        for address, value in held.items():
            await self.write(address, ~value & 0xFFFF_FFFF)
        status = await self.read(job.CODE_STATUS)
        assert status & 3 == 2, f"CODE_STATUS {status:#x} after INVALIDATE under a running job, expected BUSY"
        assert not (await self.read(job.CODE_VALID)) >> index & 1, "CODE_VALID set after INVALIDATE"
        for address, value in held.items():
            seen = await self.read(address)
            assert seen == value, f"{address:#05x} written while BUSY: reads {seen:#x}, expected {value:#x}"

        # a descriptor read after the INVALIDATE gets BAD_CODE, the running job ends on the old code
        await self.post(1, [self.noisy_decode(code.name, EBN0_POINTS[code.name][3], slot=1)])
        await self.wait_for_completions()
        status = await wait_not_busy(self)
        assert status & 3 == 0, f"CODE_STATUS {status:#x} once the job has completed"
        return index


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class Weight3InvalidateDuringLoadTest(Weight3CodeRewriteTest):
    """The INVALIDATE as soon as the job's LLRs have arrived, while they are copied into its HARQ slot."""

    busy_iterations = 1
    invalidate_delay = 0

    async def body(self):
        await self.invalidate_under_job(codes.load("w3_n192_r12"))


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class Weight3AcceptanceTest(Weight3BaseTest):
    """100 frames of w3_n192_r12 and w3_c1 over four Eb/N0 points each, compared bit for bit."""

    code_names = THROUGHPUT_CODES
    ring_size_log2 = 6
    cpl_size_log2 = 8
    frames = 100
    max_cycles = 6_000_000

    def ebn0_points(self, code):
        return EBN0_POINTS[code.name]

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
            ebn0 = self.ebn0_points(code)[(number // len(self.code_names)) % 4]
            e_bits = int(self.rng.integers(code.buf_len // 2, min(2 * code.buf_len, ratematch.MAX_E)))
            rv = int(self.rng.integers(4))
            item = self.noisy_decode(name, ebn0, rv=rv, e_bits=e_bits, slot=number % 32)
            if number in chosen:
                items[number % 4].append(item)
                desc = item[0]
                crc = zlib.crc32(self.env.memory.read(desc.in_addr, desc.e_bits))
                self.logger.info(f"frame {number}: {name} at {ebn0} dB, RV {rv}, E {e_bits}, tag {desc.tag}, "
                                 f"LLR CRC {crc:08x}")
        for ring, ring_items in items.items():
            if ring_items:
                await self.post(ring, ring_items)

        await self.wait_for_completions()
        statuses = [record.status for record in self.outcomes()]
        self.logger.info(f"model outcomes of the {len(statuses)} frames: {statuses.count(job.OK)} OK, "
                         f"{statuses.count(job.DECODE_FAIL)} DECODE_FAIL")


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class Weight3ThroughputTest(Weight3BaseTest):
    """Back-to-back frames of one weight-3 code at 6 iterations with a 200-cycle read latency."""

    backpressure = 0.0
    read_latency = 200
    frames = 24
    ring_size_log2 = 6
    cpl_size_log2 = 7

    async def configure(self):
        self.code_names = (os.environ.get("KL_W3_THROUGHPUT_CODE", THROUGHPUT_CODES[0]),)
        await super().configure()

    async def body(self):
        code = codes.load(self.code_names[0])
        per_frame = await self.stream_throughput(code)
        self.logger.info(f"throughput: {per_frame:.0f} cycles per frame at 6 iterations on {code.name}")
