"""Top-level tests of the code table's locks, refused commits and CODE_COUNT reuse."""

import pyuvm
from cocotb.triggers import ClockCycles

from klmodel import code as codes
from klmodel import job
from sequences import wait_not_busy
from top_tests import CLEAN_EBN0, TIMEOUT_US, KlBaseTest, non_converging_llrs

VALID_BIT = 0x1
BUSY_BIT = 0x2
COEFFICIENT = 0x3F << 24
SHORT_ITERATIONS = 3
CODE_REGISTERS = (job.CODE_DIM, job.CODE_RM, job.CODE_K0_01, job.CODE_K0_23, job.CODE_COUNT)


def code_status(valid=0, busy=0, reason=0):
    return valid * VALID_BIT | busy * BUSY_BIT | reason << 4


def high_entry_address(entry):
    return 0x300 + 4 * (entry - 48)


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class CodeTableLockTest(KlBaseTest):
    """Code table locks: a code invalidated under a running decode, CODE_COUNT kept through INVALIDATE,
    writes during a code's own commit, and REASON 10 ahead of reasons 1 to 9."""

    code_names = ()
    in_use_index = 1

    # The n192_r12 LLRs take about 120 cycles to reach the HARQ slot once read, so the
    # INVALIDATE lands while the job decodes and never during that copy.
    decode_delay = 600

    async def configure(self):
        await super().configure()

        # The register model shares the job model's table, so every commit and INVALIDATE
        # written through code_write also decides how the model runs the jobs.
        self.registers = job.Registers()
        self.registers.table = self.env.model.table
        self.running = None

    async def body(self):
        # the other cases run while the 30-iteration decode holds its invalidated code
        await self.run_cases([self.invalidate_under_job, self.count_reuse, self.writes_during_commit,
                              self.refused_when_valid, self.refused_during_other_commit, self.commit_after_job])

    async def run_cases(self, cases):
        # a failed case is logged and the next one still runs, each on its own table entries
        failures = []
        for case in cases:
            try:
                await case()
                self.logger.info(f"{case.__name__}: passed")
            except AssertionError as failure:
                self.logger.error(f"{case.__name__}: {failure}")
                failures.append(f"{case.__name__}: {failure}")
        assert not failures, f"{len(failures)} of {len(cases)} cases failed: " + "; ".join(failures)

    # register access beside the model
    async def code_write(self, address, data):
        await self.write(address, data)
        self.registers.write(address, data)

    async def check_reads(self, addresses, context):
        for address in addresses:
            seen = await self.read(address)
            expected = self.registers.read(address)
            assert seen == expected, f"{context}: {address:#05x} reads {seen:#x}, expected {expected:#x}"

    def check_model_status(self, wanted, context):
        modelled = self.registers.read(job.CODE_STATUS)
        assert modelled == wanted, f"{context}: the model gives CODE_STATUS {modelled:#x}, the case expects {wanted:#x}"

    async def check_status(self, wanted, context):
        self.check_model_status(wanted, context)
        status = await self.read(job.CODE_STATUS)
        assert status == wanted, f"{context}: CODE_STATUS {status:#x}, expected {wanted:#x}"

    async def write_code(self, index, code, count=True):
        dim, rm, k0_01, k0_23, entries = job.code_register_values(code)
        await self.code_write(job.CODE_SEL, index)
        fields = [(job.CODE_DIM, dim), (job.CODE_RM, rm), (job.CODE_K0_01, k0_01), (job.CODE_K0_23, k0_23)]
        if count:
            fields.append((job.CODE_COUNT, code.count))
        for address, value in fields:
            await self.code_write(address, value)
        for number, value in enumerate(entries):
            await self.code_write(job.entry_address(number), value)

    async def commit(self, code, wanted, context):
        """COMMIT on the selected entry, then CODE_STATUS once the check has ended."""
        index = self.registers.values[job.CODE_SEL]
        await self.code_write(job.CODE_CTRL, job.CODE_COMMIT)
        status = await wait_not_busy(self)
        self.env.cover.commit_status(status)
        self.check_model_status(wanted, context)
        assert status == wanted, f"{context}: CODE_STATUS {status:#x} after the commit, expected {wanted:#x}"
        if self.registers.table.valid[index]:
            self.registers.table.codes[index].name = code.name
            self.code_index[code.name] = index

    # records
    def records_of(self, item):
        submission = item.submission
        key = (submission.ring, submission.index, submission.descriptor.tag)
        return [record for record in self.env.scoreboard.records if (record.ring, record.index, record.tag) == key]

    async def wait_for_record(self, item, context):
        """Drains records until the job's own is in, with the others still running, and compares it with the model."""
        env = self.env
        deadline = env.cycles.now + self.max_cycles
        while not self.records_of(item):
            assert env.cycles.now <= deadline, f"{context}: no record after {self.max_cycles} cycles"
            await env.wait_irq_or(self.drain_cycles)
            await self.clear_irq()
            await self.drain()
        found = self.records_of(item)
        assert len(found) == 1, f"{context}: {len(found)} records"
        expected = item.results[0].record.without_phase()
        assert found[0].without_phase() == expected, f"{context}: record {found[0]}, the model gives {expected}"

    async def short_decode(self, name, slot, context):
        posted = await self.post(2, [self.noisy_decode(name, CLEAN_EBN0, slot=slot, iter_limit=SHORT_ITERATIONS)])
        status = posted[0].results[0].record.status
        assert status in (job.OK, job.DECODE_FAIL), f"{context}: the model ends the decode with status {status}"
        await self.wait_for_record(posted[0], context)

    # cases
    async def invalidate_under_job(self):
        env = self.env
        code = codes.load("n192_r12")
        index = self.in_use_index
        dim = job.code_register_values(code)[0]
        other_dim = job.code_register_values(codes.load("n384_r56"))[0]
        await self.write_code(index, code)
        await self.commit(code, code_status(valid=1), "n192_r12")

        # a frame that runs all 30 iterations
        data = non_converging_llrs(code, 0, code.buf_len, job.MAX_ITER, env.model.cnp_offset, self.rng)
        head = await self.read(job.CPL_HEAD)
        running = await self.post(0, [self.decode_descriptor(code, data, slot=0, iter_limit=job.MAX_ITER)])
        assert running[0].results[0].record.iterations == job.MAX_ITER
        self.registers.table.hold(index)
        self.running = running[0]
        await self.wait_read_done(running[0].submission.descriptor.in_addr, len(data))
        await ClockCycles(env.dut.clk, self.decode_delay)

        await self.code_write(job.CODE_CTRL, job.CODE_INVALIDATE)
        await self.code_write(job.CODE_DIM, other_dim)
        await self.code_write(job.CODE_CTRL, job.CODE_COMMIT)
        status = await self.read(job.CODE_STATUS)
        assert await self.read(job.CPL_HEAD) == head, (
            "the long decode completed before the refused COMMIT, so the case was not exercised")
        wanted = code_status(busy=1, reason=codes.BUSY)
        self.check_model_status(wanted, "COMMIT under a running job")
        assert status == wanted, f"COMMIT under a running job: CODE_STATUS {status:#x}, expected {wanted:#x}"
        self.env.cover.commit_status(status)
        await self.check_reads((job.CODE_DIM, job.CODE_VALID), "INVALIDATE under a running job")
        assert self.registers.read(job.CODE_DIM) == dim

        # posted after the INVALIDATE, so read after it
        late = await self.post(1, [self.decode_descriptor(code, data[:96], slot=1, iter_limit=2)])
        assert late[0].results[0].record.status == job.BAD_CODE
        await self.wait_for_record(late[0], "the descriptor posted after the INVALIDATE")
        await self.check_status(wanted, "n192_r12 while its job still decodes")

    async def count_reuse(self):
        old = codes.load("w3_c1")
        new = codes.load("n384_r56")
        assert old.count == 66 and old.mb == 6
        assert (new.nb, new.mb, len(new.entries), new.count) == (24, 4, 48, 0)
        index = 0

        await self.write_code(index, old)
        await self.commit(old, code_status(valid=1), "w3_c1")

        # nothing runs on it, so BUSY is never set
        await self.code_write(job.CODE_CTRL, job.CODE_INVALIDATE)
        await self.check_status(code_status(), "INVALIDATE with no job on the code")
        await self.check_reads((job.CODE_VALID, job.CODE_COUNT), "after INVALIDATE")

        await self.write_code(index, new, count=False)
        await self.commit(new, code_status(reason=codes.ORDER), "n384_r56 over w3_c1 without CODE_COUNT")
        await self.check_reads((job.CODE_COUNT, job.CODE_VALID), "after the ORDER refusal")
        assert self.registers.read(job.CODE_COUNT) == 66

        await self.code_write(job.CODE_COUNT, 0)
        await self.commit(new, code_status(valid=1), "n384_r56 with CODE_COUNT 0")
        built = self.registers.table.codes[index]
        assert built.entries == new.entries and built.count == 0, "the model built another code from the registers"
        await self.short_decode(new.name, 2, "n384_r56 on the reused entry")

    async def writes_during_commit(self):
        code = codes.load("w3_c1")
        index = 2
        dim, _, _, _, entries = job.code_register_values(code)
        other_dim = job.code_register_values(codes.load("n192_r12"))[0]
        last = high_entry_address(65)
        assert last == job.entry_address(65) == 0x344
        await self.write_code(index, code)

        # the writes must land while the check runs, so nothing is held back on the register port
        self.env.set_backpressure(0)
        try:
            start = self.env.cycles.now
            await self.code_write(job.CODE_CTRL, job.CODE_COMMIT)
            await self.code_write(last, entries[65] & ~COEFFICIENT)
            await self.code_write(job.CODE_DIM, other_dim)
            status = await self.read(job.CODE_STATUS)
            self.logger.info(f"w3_c1 CODE_STATUS {status:#x} {self.env.cycles.now - start} cycles after its COMMIT")
        finally:
            self.env.set_backpressure(self.backpressure)
        assert status & (VALID_BIT | BUSY_BIT) == BUSY_BIT, (
            f"CODE_STATUS {status:#x} after the writes: the commit had already ended, so the case was not exercised")

        status = await wait_not_busy(self)
        self.env.cover.commit_status(status)
        self.check_model_status(code_status(valid=1), "w3_c1 with writes during its commit")
        assert status == code_status(valid=1), f"CODE_STATUS {status:#x} once the commit has ended"
        await self.check_reads((job.CODE_DIM, last, job.CODE_COUNT, job.CODE_VALID), "writes during the commit")
        assert self.registers.read(job.CODE_DIM) == dim and self.registers.read(last) == entries[65]

    async def refused_when_valid(self):
        code = codes.load("n192_r12")
        index = 5
        await self.write_code(index, code)
        await self.commit(code, code_status(valid=1), "n192_r12")

        await self.code_write(job.CODE_CTRL, job.CODE_COMMIT)
        await self.check_status(code_status(valid=1, reason=codes.BUSY), "COMMIT on a valid code")
        await self.check_reads(CODE_REGISTERS + (job.CODE_VALID,), "COMMIT on a valid code")
        await self.short_decode(code.name, 3, "n192_r12 after the refused COMMIT")

    async def refused_during_other_commit(self):
        running = codes.load("w3_c1")
        illegal = codes.load("bad_dimensions_z40")
        assert codes.expected_reason("bad_dimensions_z40") == codes.DIMENSIONS and illegal.z == 40
        first, second = 4, 3
        await self.write_code(second, illegal)
        await self.write_code(first, running)

        self.env.set_backpressure(0)
        try:
            await self.code_write(job.CODE_CTRL, job.CODE_COMMIT)
            await self.code_write(job.CODE_SEL, second)
            await self.write(job.CODE_CTRL, job.CODE_COMMIT)
            refused = await self.read(job.CODE_STATUS)
            await self.code_write(job.CODE_SEL, first)
            running_status = await self.read(job.CODE_STATUS)
        finally:
            self.env.set_backpressure(self.backpressure)
        assert running_status & BUSY_BIT, (
            f"w3_c1 reads CODE_STATUS {running_status:#x} after the second COMMIT: its commit had already ended, "
            "so the case was not exercised")

        # the model commits at once, so the refusal that the running commit causes is set by hand
        self.registers.table.reason[second] = codes.BUSY
        wanted = code_status(reason=codes.BUSY)
        assert refused == wanted, f"COMMIT during another code's commit: CODE_STATUS {refused:#x}, expected {wanted:#x}"
        self.env.cover.commit_status(refused)

        status = await wait_not_busy(self)
        assert status == code_status(valid=1), f"w3_c1: CODE_STATUS {status:#x} once its commit has ended"
        await self.code_write(job.CODE_SEL, second)
        await self.check_status(wanted, "Z = 40 after the refused COMMIT")
        await self.check_reads(CODE_REGISTERS + (job.CODE_VALID,), "Z = 40 after the refused COMMIT")
        await self.commit(illegal, code_status(reason=codes.DIMENSIONS), "Z = 40 committed alone")

    async def commit_after_job(self):
        assert self.running is not None, "no decode was started on the invalidated code"
        code = codes.load("n192_r12")
        await self.wait_for_record(self.running, "the decode on the invalidated code")
        self.registers.table.release(self.in_use_index)

        await self.code_write(job.CODE_SEL, self.in_use_index)
        await self.check_status(code_status(reason=codes.BUSY), "once the job has completed")
        await self.commit(code, code_status(valid=1), "n192_r12 committed again")
        await self.check_reads(CODE_REGISTERS + (job.CODE_VALID,), "n192_r12 committed again")
