"""Top-level tests of the trellis-EMS check node, each a pyuvm test class."""

import os

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from cover import is_tems, row_weights
from klmodel import code as codes
from klmodel import channel, decoder, job, ratematch
from klmodel.job import entry_address
from sequences import AbortSeq, ProgramCodeSeq, wait_not_busy
from stimulus import awgn_llrs, frame, llr_bytes, noise_free_llrs, sent_bits
from top_tests import STATUS_HIST_BUSY, TIMEOUT_US, non_converging_llrs
from w3_tests import RELEASE_1_0_MAP, SIDE_EFFECTS, Weight3AcceptanceTest, Weight3BaseTest

ID_VALUE = job.ID_VALUE
CODE_CNP = job.CODE_CNP
CNP_MASK = 0x00FF_0101
CNP_TEMS = 1
THROUGHPUT_ITERATIONS = 6

# weight-3 registers, and addresses still undefined
WEIGHT_3_MAP = {"CODE_COUNT": 0x05C, "CODE_ENTRY_HIGH": 0x300}
UNDEFINED = (0x068, 0x0FC, 0x1C0, 0x1FC, 0x2FC, 0x360, 0x7FC)

# Eb/N0 points by code, from the first frame errors to nearly none
EBN0_POINTS = {
    "n192_r12": (1.0, 1.5, 2.0, 3.0),
    "n384_r13": (1.5, 2.0, 2.5, 3.5),
    "t_n192_r12": (1.0, 1.5, 2.0, 3.0),
    "t_n192_rw3": (1.0, 1.5, 2.0, 3.0),
    "t_n384_z64": (2.0, 2.5, 3.0, 4.0),
    "t_n384_r56_w3": (3.0, 3.5, 4.0, 5.0),
    "t_n384_rw22": (3.5, 4.0, 4.5, 5.0),
    "t_n384_r56_ps": (3.5, 4.0, 4.5, 5.0),
}


def ebn0_points(code):
    if code.name in EBN0_POINTS:
        return EBN0_POINTS[code.name]
    rate = code.info_symbols / (code.n - code.punct - code.shorten)
    if rate < 0.4:
        return (1.5, 2.0, 2.5, 3.5)
    if rate < 0.6:
        return (1.0, 1.5, 2.0, 3.0)
    if rate < 0.75:
        return (2.0, 2.5, 3.0, 4.0)
    return (3.0, 3.5, 4.0, 5.0)


def tems_names():
    """The accepted T-EMS test codes, t_*.json."""
    names = [name for name in codes.names() if name.startswith("t_") and codes.expected_reason(name) == codes.ACCEPTED]
    assert names, "no T-EMS test codes in the code folder"
    for name in names:
        assert is_tems(codes.load(name)), f"{name} is not committed with the T-EMS check node"
    return tuple(names)


def tems_name(wanted, what):
    found = [name for name in tems_names() if wanted(codes.load(name))]
    assert found, f"no T-EMS test code {what}"
    return found[0]


def punctured_name():
    return tems_name(lambda code: code.punct and code.shorten, "with punctured and shortened symbols")


def light_row_name():
    return tems_name(lambda code: row_weights(code)[0] == 3, "with a row of weight 3")


def z64_name():
    return tems_name(lambda code: code.z == 64, "at Z = 64")


def variant(code, name, offset):
    """The code under another name, with its own offset or none."""
    data = {**code.to_dict(), "name": name, "offset": offset}
    return codes.Code.from_dict(data)


def model_result(code, rv, data, iter_limit, offset):
    staging = ratematch.rx(code, rv, data)
    decisions, used, weight = decoder.decode(code, ratematch.to_soft(code, staging), iter_limit, offset)
    return decisions[0], int(used[0]), int(weight[0])


class TemsBaseTest(Weight3BaseTest):
    """Picks its codes when it starts, so that a missing code file fails the test and not the import."""

    def pick_codes(self):
        return ("t_n192_r12",)

    async def configure(self, rings=range(4)):
        self.code_names = self.pick_codes()
        await super().configure(rings)

    def offset_of(self, code):
        return code.job_offset(self.env.model.cnp_offset)

    def chosen(self, code, rv, ebn0, iter_limit, wanted, e_bits=None, tries=200):
        """LLR bytes of a frame whose model decode (iterations, weight) passes wanted."""
        e_bits = e_bits or code.buf_len
        for _ in range(tries):
            _, _, data = frame(code, rv, e_bits, ebn0, self.rng)
            _, used, weight = model_result(code, rv, data, iter_limit, self.offset_of(code))
            if wanted(used, weight):
                return data
        raise AssertionError(f"no {code.name} frame at {ebn0} dB gives the wanted outcome in {tries} tries")

    def failing(self, code, rv, iterations, ebn0=-1.0):
        return non_converging_llrs(code, rv, code.buf_len, iterations, self.offset_of(code), self.rng, ebn0_db=ebn0)

    def clean(self, code, rv, e_bits=None):
        e_bits = e_bits or code.buf_len
        _, word, _ = frame(code, rv, e_bits, 5.0, self.rng)
        return llr_bytes(noise_free_llrs(sent_bits(code, rv, e_bits, word)), self.rng)

    async def stream(self, names, frames, iterations=THROUGHPUT_ITERATIONS):
        """Posts frames of the codes in turn on ring 0, each failing at the iteration limit, and
        returns the cycles per frame between the completions of the middle half of the stream."""
        items = []
        for number in range(frames):
            code = codes.load(names[number % len(names)])
            rv = number % 4
            data = self.failing(code, rv, iterations)
            items.append(self.decode_descriptor(code, data, rv=rv, slot=number % 32, iter_limit=iterations))
        await self.post(0, items)
        await self.wait_for_completions()

        # the two decoder slots fill at the start and run dry at the end, and finish in pairs
        times = self.env.checker.checker.cpl_response_cycles[-frames:]
        self.logger.info(f"completions of {', '.join(names)} at cycles {times}")
        quarter = frames // 4
        return (times[3 * quarter] - times[quarter]) / (2 * quarter)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class TemsRegisterTest(TemsBaseTest):
    """ID, the register maps of release 1.0 and of weight-3 codes, CODE_CNP and the new refusals."""

    backpressure = 0.3

    async def configure(self):
        pass

    async def body(self):
        await self.register_map()
        await self.code_cnp()
        await self.locks()
        await self.refusals()

    async def register_map(self):
        seen = await self.read(job.ID)
        assert seen == ID_VALUE, f"ID reads {seen:#010x}, expected {ID_VALUE:#010x}"
        for name, address in {**RELEASE_1_0_MAP, **WEIGHT_3_MAP, "CODE_CNP": CODE_CNP}.items():
            assert getattr(job, name) == address, f"{name} is at {getattr(job, name):#05x} in the model"

        model = job.Registers()
        rings = [RELEASE_1_0_MAP[name] + job.RING_STRIDE * ring for ring in range(job.RINGS)
                 for name in ("RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_HEAD", "RING_TAIL", "RING_CTRL")]
        addresses = [address for name, address in RELEASE_1_0_MAP.items() if not name.startswith("RING_")] + rings
        addresses += [job.CODE_COUNT, CODE_CNP, entry_address(47), entry_address(48), entry_address(71)]
        addresses += list(UNDEFINED)
        for address in addresses:
            seen = await self.read(address)
            expected = model.read(address) | (STATUS_HIST_BUSY if address == job.STATUS else 0)
            assert seen == expected, f"reset value of {address:#05x} is {seen:#x}, expected {expected:#x}"

        skipped = {RELEASE_1_0_MAP[name] for name in SIDE_EFFECTS}
        skipped |= {RELEASE_1_0_MAP["RING_CTRL"] + job.RING_STRIDE * ring for ring in range(job.RINGS)}
        for address in addresses:
            if address in skipped or address == job.STATUS:
                continue
            for data in (0xFFFF_FFFF, int(self.rng.integers(1 << 32))):
                await self.write(address, data)
                model.write(address, data)
                seen = await self.read(address)
                assert seen == model.read(address), (
                    f"after writing {data:#x} to {address:#05x}: read {seen:#x}, expected {model.read(address):#x}")

    async def code_cnp(self):
        # the register sweep left CODE_SEL at a random entry, so start from entries it did not touch
        selected = (await self.read(job.CODE_SEL)) & 0xF
        untouched = [index for index in (0, 7, 15) if index != selected]
        for index in untouched:
            await self.write(job.CODE_SEL, index)
            seen = await self.read(CODE_CNP)
            assert seen == 0, f"CODE_CNP of code {index} reads {seen:#x} after reset"

        # one value per entry, with byte strobes
        values = {index: int(self.rng.integers(1 << 32)) & CNP_MASK for index in untouched}
        for index, value in values.items():
            await self.write(job.CODE_SEL, index)
            await self.write(CODE_CNP, value | ~CNP_MASK & 0xFFFF_FFFF)
        for index, value in values.items():
            await self.write(job.CODE_SEL, index)
            seen = await self.read(CODE_CNP)
            assert seen == value, f"CODE_CNP of code {index} reads {seen:#x}, expected {value:#x}"

        index = untouched[0]
        await self.write(job.CODE_SEL, index)
        expected = values[index]
        for data, strobe in ((0xFFFF_FFFF, 0x4), (0, 0x1), (0x0000_0100, 0x2), (0x1234_5600, 0xE), (0xFF01, 0x1)):
            expected = job.Registers.merge(expected, data, strobe, CNP_MASK)
            await self.write(CODE_CNP, data, strobe)
            seen = await self.read(CODE_CNP)
            assert seen == expected, (
                f"CODE_CNP after writing {data:#010x} with strobe {strobe:#x}: {seen:#x}, expected {expected:#x}")

    async def locks(self):
        env = self.env

        # locked while valid
        small = codes.load("t_n192_r12")
        sequence = await ProgramCodeSeq(env, 3, small).run()
        assert sequence.status == 1, f"t_n192_r12 not accepted, CODE_STATUS {sequence.status:#x}"
        cnp = small.cnp
        await self.write(CODE_CNP, cnp ^ CNP_MASK)
        seen = await self.read(CODE_CNP)
        assert seen == cnp, f"CODE_CNP written while the code is valid: {seen:#x}, expected {cnp:#x}"
        await self.write(job.CODE_CTRL, job.CODE_COMMIT)
        status = await self.read(job.CODE_STATUS)
        env.cover.commit_status(status)
        assert status == 1 | codes.BUSY << 4, f"COMMIT of a valid T-EMS code gives CODE_STATUS {status:#x}"

        # locked during its own commit, where KIND 0 would refuse the code with CHECK_NODE
        large = codes.load("t_n384_r56_w3")
        await ProgramCodeSeq(env, 4, large, commit=False).run()
        await self.write(job.CODE_CTRL, job.CODE_COMMIT)
        await self.write(CODE_CNP, 0)
        status = await self.read(job.CODE_STATUS)
        assert status & 2, f"the commit of t_n384_r56_w3 ended before CODE_CNP was written, CODE_STATUS {status:#x}"
        status = await wait_not_busy(self)
        env.cover.commit_status(status)
        assert status == 1, f"CODE_STATUS {status:#x} after a CODE_CNP write during the commit"
        seen = await self.read(CODE_CNP)
        assert seen == large.cnp, f"CODE_CNP written during the commit: {seen:#x}"

        # kept through INVALIDATE, then writable
        await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        await wait_not_busy(self)
        seen = await self.read(CODE_CNP)
        assert seen == large.cnp, f"CODE_CNP reads {seen:#x} after INVALIDATE"
        await self.write(CODE_CNP, 0)
        assert await self.read(CODE_CNP) == 0, "CODE_CNP not writable after INVALIDATE"

    async def refusals(self):
        slot = 10
        for name, intended, code, cnp in refused_codes():
            expected = model_reason(code, cnp)
            assert expected == intended, f"{name}: the model gives reason {expected}, the case was built for {intended}"
            sequence = await ProgramCodeSeq(self.env, slot, code, cnp=cnp).run()
            wanted = (expected << 4) | (expected == codes.ACCEPTED)
            assert sequence.status == wanted, f"{name}: CODE_STATUS {sequence.status:#x}, expected {wanted:#x}"
            if expected == codes.ACCEPTED:
                await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
                await wait_not_busy(self)


def model_reason(code, cnp):
    model = job.Registers()
    dim, rm, k0_01, k0_23, entries = job.code_register_values(code)
    for address, value in ((job.CODE_DIM, dim), (job.CODE_RM, rm), (job.CODE_K0_01, k0_01),
                           (job.CODE_K0_23, k0_23), (job.CODE_COUNT, code.count), (CODE_CNP, cnp)):
        model.write(address, value)
    for number, word in enumerate(entries):
        model.write(entry_address(number), word)
    model.write(job.CODE_CTRL, job.CODE_COMMIT)
    return model.read(job.CODE_STATUS) >> 4


def refused_codes():
    """Codes at the edges of the check-node rules, each with its CODE_CNP and the reason it was built for."""
    heavy = codes.load("t_n384_r56_w3")
    widest = codes.load("t_n384_rw22")
    weight12 = codes.load("n384_r56")

    def edited(base, add=(), replace=None):
        entries = list(base.entries) if replace is None else list(replace)
        data = {**base.to_dict(), "entries": sorted(entries + list(add)), "name": None}
        data.pop("count", None)
        return codes.Code.from_dict(data)

    def row_of(base, weight):
        counts = np.bincount([entry[0] for entry in base.entries], minlength=base.mb)
        return int(np.flatnonzero(counts == weight)[0])

    # rows of weight 13 and 16, and a row of weight 2, in otherwise legal codes
    thirteen = codes.load("bad_row_weight_13")
    two = codes.load("bad_row_weight_2")
    parity = widest.nb - widest.mb
    top = row_of(widest, 22)

    # a parity entry added to the row of 22 gives it 23, which the parity rule refuses first
    other = next(col for col in range(parity, widest.nb)
                 if top not in {entry[0] for entry in widest.entries if entry[1] == col})
    twenty_three = edited(widest, add=[(top, other, 0, 9)])

    zero = list(heavy.entries)
    zero[-1] = zero[-1][:3] + (0,)
    coefficient_0 = edited(heavy, replace=zero)

    return [
        ("row weight 17 with KIND 0", codes.CHECK_NODE, heavy, 0),
        ("row weight 22 with KIND 0", codes.CHECK_NODE, widest, 0),
        ("row weight 22 with KIND 0 and OFFSET_EN", codes.CHECK_NODE, widest, codes.CNP_OFFSET_EN | 2 << codes.CNP_OFFSET_SHIFT),
        ("row weight 22 with KIND 1", codes.ACCEPTED, widest, CNP_TEMS),
        ("row weight 12 with KIND 0", codes.ACCEPTED, weight12, 0),
        ("row weights 13 and 16 with KIND 0", codes.CHECK_NODE, thirteen, 0),
        ("row weights 13 and 16 with KIND 1", codes.ACCEPTED, thirteen, CNP_TEMS),
        ("row weight 2 with KIND 1", codes.ROW_WEIGHT, two, CNP_TEMS),
        ("row weight 2 with KIND 0", codes.ROW_WEIGHT, two, 0),
        ("row weight 23 with KIND 1", codes.PARITY, twenty_three, CNP_TEMS),
        ("row weight 23 with KIND 0", codes.PARITY, twenty_three, 0),
        ("row weight 17 and a coefficient 0 with KIND 0", codes.ENTRY, coefficient_0, 0),
    ]


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class TemsDecodeSweepTest(TemsBaseTest):
    """A frame of every T-EMS code, at a point with failures or one where nearly all converge, then erasures."""

    def pick_codes(self):
        return tems_names()

    async def body(self):
        items = {ring: [] for ring in range(job.RINGS)}
        number = 0
        for name in self.code_names:
            code = codes.load(name)
            ebn0 = ebn0_points(code)[1 + 2 * (number % 2)]
            rv = int(self.rng.integers(4))
            iter_limit = int(self.rng.choice([2, 3]))
            e_bits = code.buf_len if number % 2 else int(self.rng.integers(code.buf_len // 2, 2 * code.buf_len))
            items[number % 4].append(self.w3_decode(name, ebn0, rv=rv, e_bits=e_bits, iter_limit=iter_limit))
            number += 1

        # half the buffer of the punctured code sent noise-free, then a frame with every LLR at 0
        half = codes.load(punctured_name())
        erased = self.clean(half, 1, half.buf_len // 2)
        blank = codes.load(z64_name())
        zeros = llr_bytes(np.zeros(blank.buf_len, dtype=np.int64), self.rng)
        for code, data in ((half, erased), (blank, zeros)):
            items[number % 4].append(self.decode_descriptor(code, data, rv=1, slot=self.slot(), iter_limit=3))
            number += 1

        for ring, ring_items in items.items():
            await self.post(ring, ring_items)

        records = self.outcomes()
        assert any(record.iterations > 1 for record in records), "no swept frame needs a second iteration"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class TemsEncodeTest(TemsBaseTest):
    """Encodes on every T-EMS code, galois on the sent codewords, then a noise-free decode of each."""

    def pick_codes(self):
        return tems_names()

    async def body(self):
        jobs = []
        for number, name in enumerate(self.code_names):
            code = codes.load(name)
            lengths = [(number % 4, code.buf_len + int(self.rng.integers(0, 200)))]
            if number % 2:
                lengths.append(((number + 1 + int(self.rng.integers(3))) % 4, int(self.rng.integers(1, code.buf_len))))
            for rv, e_bits in lengths:
                info = self.rng.integers(0, 64, size=code.info_symbols)
                desc, canary = self.encode_descriptor(code, info, rv, e_bits)
                jobs += [(info, item) for item in await self.post(rv, [(desc, canary)])]
        await self.wait_for_completions()

        posted = await self.decode_sent_codewords(jobs)
        assert len(posted) == len(self.code_names), f"{len(posted)} full-length encodes for {len(self.code_names)} codes"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class TemsInterleaveTest(TemsBaseTest):
    """EMS and T-EMS frames sharing the decoder in both orders, and row weights 22 and 3 back to back."""

    def pick_codes(self):
        return tuple(dict.fromkeys(("n192_r12", "t_n192_r12", "t_n384_r56_w3", "t_n384_rw22", light_row_name(),
                                    "n384_r13")))

    async def body(self):
        # EMS, T-EMS and EMS on one ring, so that the second EMS frame joins the T-EMS one in the decoder
        names = ("n192_r12", "t_n384_r56_w3", "n192_r12")
        items = [self.w3_decode(name, ebn0_points(codes.load(name))[1], rv=number, iter_limit=3)
                 for number, name in enumerate(names)]
        start = self.env.cycles.now
        await self.post(0, items)
        await self.wait_for_completions()
        self.logger.info(f"{', '.join(names)}: {self.env.cycles.now - start} cycles")

        # weight 22 then 3 with either kind behind it, and 3 then 22
        light = light_row_name()
        assert row_weights(codes.load("t_n384_rw22"))[1] == 22, "t_n384_rw22 has no row of weight 22"
        assert row_weights(codes.load("n384_r13"))[0] == 3, "n384_r13 has no row of weight 3"
        before = self.env.cover.counts["row_weight_22_then_3"]
        sequence = ("t_n384_rw22", light, "t_n384_rw22", "n384_r13")
        items = [self.w3_decode(name, ebn0_points(codes.load(name))[3], rv=1, iter_limit=2) for name in sequence]
        await self.post(3, items)
        await self.wait_for_completions()
        hits = self.env.cover.counts["row_weight_22_then_3"] - before
        assert hits >= 2, f"row weight 22 then 3 seen {hits} times in fetch order, posted twice"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class TemsHarqAbortTest(TemsBaseTest):
    """COMBINE on a T-EMS code, an abort while a T-EMS frame decodes, early stop beside a long T-EMS frame."""

    decode_cycles = 1500
    long_iterations = 6

    def pick_codes(self):
        return ("t_n192_r12", "t_n384_r56_w3", "n192_r12")

    async def body(self):
        env = self.env
        code = codes.load("t_n192_r12")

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

        # abort a T-EMS frame while it decodes beside an EMS one, then COMBINE onto its slot
        heavy = codes.load("t_n384_r56_w3")
        busy = self.decode_descriptor(heavy, self.failing(heavy, 0, job.MAX_ITER), slot=5, iter_limit=job.MAX_ITER)
        beside = self.w3_decode("n192_r12", EBN0_POINTS["n192_r12"][1], rv=1, iter_limit=3)
        jobs = await self.post(1, [busy, beside], expect=False)
        await self.wait_read_done(busy[0].in_addr, busy[0].e_bits)
        await ClockCycles(env.dut.clk, self.decode_cycles)
        await AbortSeq(env, busy[0].tag).run()
        self.expect_run(jobs[:1], job.ABORT_DECODING)
        self.expect_run(jobs[1:])
        await self.wait_for_completions()
        follow = self.w3_decode(heavy.name, ebn0_points(heavy)[3], rv=2, slot=5, combine=1, iter_limit=2)
        await self.post(1, [follow])
        await self.wait_for_completions()

        # short frames that stop early beside a long one
        items = [self.decode_descriptor(code, self.failing(code, 0, self.long_iterations), slot=self.slot(),
                                        iter_limit=self.long_iterations)]
        for rv in (1, 2, 3):
            data = self.chosen(code, rv, ebn0_points(code)[3], 6, lambda used, weight: weight == 0 and 2 <= used <= 3)
            items.append(self.decode_descriptor(code, data, rv=rv, slot=self.slot(), iter_limit=6))
        await self.post(2, items)
        await self.wait_for_completions()

        valid = await self.read(job.SLOT_VALID)
        expected = env.model.harq.valid_mask()
        assert valid == expected, f"SLOT_VALID {valid:#010x}, expected {expected:#010x}"


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class TemsOffsetTest(TemsBaseTest):
    """Per-code offsets on EMS and T-EMS codes beside codes that take CNP_OFFSET, on frames that tell them apart."""

    cnp_offset = 5
    iter_limit = 6
    frames_per_code = 1

    def pick_codes(self):
        return ()

    async def configure(self, rings=range(4)):
        await super().configure(rings)
        ems = codes.load("n192_r12")
        tems = codes.load("t_n192_r12")
        self.variants = [
            variant(ems, "n192_r12_offset_1", 1),
            variant(tems, "t_n192_r12_offset_6", 6),
            variant(ems, "n192_r12_register", None),
            variant(tems, "t_n192_r12_register", None),
        ]
        for index, code in enumerate(self.variants):
            await self.program(index, code)
        await self.write(job.CNP_OFFSET, self.cnp_offset)
        self.env.model.cnp_offset = self.cnp_offset

    def telling(self, code, rv, tries=12):
        """LLR bytes whose model decode with the code's own offset differs from one with every other
        offset used here, converging where such a frame turns up within the tries."""
        own = self.offset_of(code)
        others = {self.offset_of(other) for other in self.variants} - {own}
        assert others, "the codes share one offset"
        for ebn0, converged in ((ebn0_points(code)[2], True), (ebn0_points(code)[1], False)):
            for _ in range(tries):
                _, _, data = frame(code, rv, code.buf_len, ebn0, self.rng)
                mine = model_result(code, rv, data, self.iter_limit, own)
                if converged and mine[2]:
                    continue
                if all(not same_result(mine, model_result(code, rv, data, self.iter_limit, offset)) for offset in others):
                    return data
        raise AssertionError(f"no {code.name} frame in {2 * tries} tells offset {own} from {sorted(others)}")

    async def body(self):
        offsets = [self.offset_of(code) for code in self.variants]
        assert len(set(offsets[:2] + [self.cnp_offset])) == 3, f"offsets {offsets} do not differ"
        items = []
        for number in range(self.frames_per_code):
            for code in self.variants:
                rv = (number + len(items)) % 4
                items.append(self.decode_descriptor(code, self.telling(code, rv), rv=rv, slot=self.slot(),
                                                    iter_limit=self.iter_limit))
        for ring in range(2):
            await self.post(ring, items[ring::2])


def same_result(first, second):
    return first[1:] == second[1:] and np.array_equal(first[0], second[0])


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class TemsResetTest(TemsBaseTest):
    """Reset while T-EMS frames decode, a CODE_CNP write offered in the first cycle after it, and a clean restart."""

    def pick_codes(self):
        return ("t_n384_r56_w3", "n192_r12")

    async def body(self):
        env = self.env
        dut = env.dut
        heavy = codes.load("t_n384_r56_w3")
        items = [self.decode_descriptor(heavy, self.failing(heavy, rv, 4), rv=rv, slot=rv, iter_limit=4)
                 for rv in range(3)]
        items.append(self.w3_decode("n192_r12", 1.5, slot=3))
        await self.post(0, items[:2], expect=False)
        await self.post(2, items[2:], expect=False)
        await self.wait_read_done(items[0][0].in_addr, items[0][0].e_bits)
        await ClockCycles(dut.clk, int(self.rng.integers(500, 2000)))

        # CODE_CNP stays locked while the invalidated code still has jobs
        cnp = heavy.cnp
        await self.write(job.CODE_SEL, self.code_index[heavy.name])
        await self.write(job.CODE_CTRL, job.CODE_INVALIDATE)
        await self.write(CODE_CNP, cnp ^ CNP_MASK)
        status = await self.read(job.CODE_STATUS)
        assert status & 3 == 2, f"CODE_STATUS {status:#x} after INVALIDATE under running jobs, expected BUSY"
        seen = await self.read(CODE_CNP)
        assert seen == cnp, f"CODE_CNP written while BUSY: reads {seen:#x}, expected {cnp:#x}"

        # the register port is idle here, so the write below is the only access
        written = CNP_TEMS | codes.CNP_OFFSET_EN | 7 << codes.CNP_OFFSET_SHIFT
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await RisingEdge(dut.clk)
        write = cocotb.start_soon(env.axil.write(CODE_CNP, written.to_bytes(4, "little")))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        response = await write
        assert int(response.resp) == 0, f"the CODE_CNP write after reset answered {response.resp}"

        env.software = type(env.software)()
        env.model.harq = type(env.model.harq)()
        env.model.table = job.CodeTable()
        env.scoreboard.records.clear()
        seen = await self.read(CODE_CNP)
        assert seen == written, f"CODE_CNP reads {seen:#x} after a write in the first cycle after reset"
        model = job.Registers()
        model.write(CODE_CNP, written)
        for address in sorted(model.values) + [CODE_CNP]:
            seen = await self.read(address)
            expected = model.read(address) | (STATUS_HIST_BUSY if address == job.STATUS else 0)
            assert seen == expected, f"after reset {address:#05x} reads {seen:#x}, expected {expected:#x}"
        await self.write(job.CODE_SEL, 1)
        assert await self.read(CODE_CNP) == 0, "CODE_CNP of code 1 not 0 after reset"

        await self.configure()
        items = [self.w3_decode("t_n384_r56_w3", ebn0_points(heavy)[3], rv=rv, iter_limit=3) for rv in range(2)]
        items.append(self.w3_decode("n192_r12", 3.0, rv=2))
        await self.post(1, items)


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class TemsAcceptanceTest(TemsBaseTest, Weight3AcceptanceTest):
    """100 frames of the three acceptance codes over four Eb/N0 points each, compared bit for bit."""

    max_cycles = 12_000_000

    def pick_codes(self):
        return ("t_n384_r56_w3", "t_n384_rw22", punctured_name())

    def ebn0_points(self, code):
        return ebn0_points(code)


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class TemsThroughputTest(TemsBaseTest):
    """Back-to-back frames at 6 iterations with a 200-cycle read latency, of one code or of codes in turn."""

    backpressure = 0.0
    read_latency = 200
    frames = 24
    ring_size_log2 = 6
    cpl_size_log2 = 7
    max_cycles = 2_000_000

    def pick_codes(self):
        return tuple(os.environ.get("KL_TEMS_THROUGHPUT_CODES", "t_n384_r56_w3").split(","))

    async def body(self):
        per_frame = await self.stream(self.code_names, self.frames)
        with open(os.environ.get("KL_THROUGHPUT_FILE", "throughput.txt"), "w") as handle:
            handle.write(f"{per_frame:.1f}\n")
        self.logger.info(f"throughput: {per_frame:.0f} cycles per frame at 6 iterations on {', '.join(self.code_names)}")
