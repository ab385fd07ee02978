"""Register sequences: what software does to the block."""

from cocotb.triggers import ClockCycles
from pyuvm import uvm_sequence, uvm_sequence_item

from klmodel import job

POLL_CYCLES = 50
COMMIT_POLLS = 200


class RegItem(uvm_sequence_item):
    def __init__(self, name, address, data=None, strobe=0xF):
        super().__init__(name)
        self.address = address
        self.data = data
        self.strobe = strobe
        self.result = None
        self.start_cycle = None
        self.end_cycle = None

    @property
    def is_write(self):
        return self.data is not None

    def __str__(self):
        if self.is_write:
            return f"write {self.address:#05x} = {self.data:#010x} strobe {self.strobe:#x}"
        return f"read {self.address:#05x} -> {self.result}"


class RegSequence(uvm_sequence):
    """Base of every register sequence, with single accesses as helpers."""

    def __init__(self, name, env):
        super().__init__(name)
        self.env = env

    async def run(self):
        await self.start(self.env.regs.sequencer)
        return self

    async def access(self, address, data=None, strobe=0xF):
        item = RegItem("reg", address, data, strobe)
        await self.start_item(item)
        await self.finish_item(item)
        return item

    async def read(self, address):
        return (await self.access(address)).result

    async def write(self, address, data, strobe=0xF):
        await self.access(address, data, strobe)


class ReadSeq(RegSequence):
    def __init__(self, env, address):
        super().__init__("read", env)
        self.address = address
        self.item = None

    async def body(self):
        self.item = await self.access(self.address)


class WriteSeq(RegSequence):
    def __init__(self, env, address, data, strobe=0xF):
        super().__init__("write", env)
        self.address = address
        self.data = data
        self.strobe = strobe

    async def body(self):
        await self.write(self.address, self.data, self.strobe)


class ProgramCodeSeq(RegSequence):
    """Selects a table entry, writes the code and commits it, then waits for the check to end.

    CODE_CNP is written every time, 0 for an EMS code without its own offset, because the entry
    keeps the value of the code it held before."""

    def __init__(self, env, index, code, commit=True, count=None, cnp=None):
        super().__init__("program_code", env)
        self.index = index
        self.code = code
        self.commit = commit
        self.count = count
        self.cnp = cnp
        self.status = None

    async def body(self):
        dim, rm, k0_01, k0_23, entries = job.code_register_values(self.code)
        count = self.code.count if self.count is None else self.count
        await self.write(job.CODE_SEL, self.index)
        await self.write(job.CODE_DIM, dim)
        await self.write(job.CODE_RM, rm)
        await self.write(job.CODE_K0_01, k0_01)
        await self.write(job.CODE_K0_23, k0_23)
        await self.write(job.CODE_COUNT, count)
        await self.write(job.CODE_CNP, self.code.cnp if self.cnp is None else self.cnp)
        for number, value in enumerate(entries):
            await self.write(job.entry_address(number), value)
        if self.commit:
            await self.write(job.CODE_CTRL, job.CODE_COMMIT)
            self.status = await wait_not_busy(self)
            self.env.cover.commit_status(self.status)


async def wait_not_busy(sequence):
    for _ in range(COMMIT_POLLS):
        status = await sequence.read(job.CODE_STATUS)
        if not status & 2:
            return status
    raise AssertionError(f"CODE_STATUS still BUSY after {COMMIT_POLLS} reads")


class RingSetupSeq(RegSequence):
    def __init__(self, env, ring, base, size_log2, enable=True):
        super().__init__("ring_setup", env)
        self.ring = ring
        self.base = base
        self.size_log2 = size_log2
        self.enable = enable

    async def body(self):
        offset = self.ring * job.RING_STRIDE
        await self.write(job.RING_CTRL + offset, 0)
        await self.write(job.RING_BASE_LO + offset, self.base & 0xFFFF_FFFF)
        await self.write(job.RING_BASE_HI + offset, self.base >> 32)
        await self.write(job.RING_SIZE + offset, self.size_log2)
        if self.enable:
            await self.write(job.RING_CTRL + offset, 1)


class CompletionSetupSeq(RegSequence):
    def __init__(self, env, base, size_log2, irq_enable=job.IRQ_CPL | job.IRQ_CPL_WRITE_ERR | job.IRQ_DESC_ERR):
        super().__init__("cpl_setup", env)
        self.base = base
        self.size_log2 = size_log2
        self.irq_enable = irq_enable

    async def body(self):
        await self.write(job.CPL_CTRL, 0)
        await self.write(job.CPL_BASE_LO, self.base & 0xFFFF_FFFF)
        await self.write(job.CPL_BASE_HI, self.base >> 32)
        await self.write(job.CPL_SIZE, self.size_log2)
        await self.write(job.IRQ_COALESCE, 1)
        await self.write(job.IRQ_ENABLE, self.irq_enable)
        await self.write(job.CPL_CTRL, 1)


class PostSeq(RegSequence):
    """Writes descriptors into a ring in memory and advances RING_HEAD once for the batch."""

    def __init__(self, env, ring, descriptors):
        super().__init__("post", env)
        self.ring = ring
        self.descriptors = descriptors
        self.indices = []

    async def body(self):
        state = self.env.software.rings[self.ring]
        offset = self.ring * job.RING_STRIDE
        size = 1 << state.size_log2
        pending = list(self.descriptors)
        while pending:
            tail = await self.read(job.RING_TAIL + offset)
            room = (tail - state.head - 1) % size
            if room == 0:
                await ClockCycles(self.env.dut.clk, POLL_CYCLES)
                continue
            for desc in pending[:room]:
                self.env.memory.write(state.base + job.DESC_BYTES * state.head, desc.pack())
                self.env.monitor.stage(self.ring, state.head, desc)
                self.indices.append(state.head)
                state.head = (state.head + 1) % size
            pending = pending[room:]
            await self.write(job.RING_HEAD + offset, state.head)


class DrainSeq(RegSequence):
    """Reads every record between CPL_TAIL and CPL_HEAD, passes it on and frees the entries."""

    def __init__(self, env):
        super().__init__("drain", env)
        self.records = []

    async def body(self):
        software = self.env.software
        head = await self.read(job.CPL_HEAD)
        responses = self.env.checker.checker.cpl_responses
        size = 1 << software.cpl_size_log2
        count = (head - software.cpl_tail) % size
        if software.cpl_taken + count > software.cpl_responses_base + responses:
            self.env.scoreboard.error(
                f"CPL_HEAD {head} passes {software.cpl_taken + count} records, "
                f"only {responses - software.cpl_responses_base} write responses seen"
            )
        for _ in range(count):
            address = software.cpl_base + job.CPL_BYTES * software.cpl_tail
            data = bytes(self.env.memory.read(address, job.CPL_BYTES))
            self.records.append((software.cpl_taken, data))
            self.env.scoreboard.record(data, software.cpl_taken, software.cpl_size_log2)
            software.cpl_taken += 1
            software.cpl_tail = (software.cpl_tail + 1) % size
        if count:
            await self.write(job.CPL_TAIL, software.cpl_tail)


class AbortSeq(RegSequence):
    def __init__(self, env, tag):
        super().__init__("abort", env)
        self.tag = tag

    async def body(self):
        await self.write(job.ABORT, self.tag)


class FlushSeq(RegSequence):
    def __init__(self, env, mask):
        super().__init__("flush", env)
        self.mask = mask

    async def body(self):
        await self.write(job.FLUSH, self.mask)
