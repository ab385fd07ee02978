"""AxiRam with a read latency per burst, error regions and a protocol monitor for the kl_dma tests."""

import random
from collections import deque

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiBus, AxiResp
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

BEAT = 16
PAGE = 4096


def pauses(rng, probability):
    while True:
        yield rng.random() < probability


def region_response(address, regions):
    for low, high, resp in regions:
        if address < high and low < address + BEAT:
            return resp
    return AxiResp.OKAY


class Clock:
    """Cycle count of the DUT clock."""

    def __init__(self, clk):
        self.clk = clk
        self.now = 0
        cocotb.start_soon(self._count())

    async def _count(self):
        while True:
            await RisingEdge(self.clk)
            self.now += 1

    async def wait_until(self, cycle):
        while self.now < cycle:
            await RisingEdge(self.clk)


class LatencyRead(AxiRamRead):
    """R beats of a burst start a set number of cycles after its AR, with any number in flight.

    Bursts of one ID leave in order; a random extra delay lets bursts of different IDs overtake.
    """

    def __init__(self, owner, bus, clock, reset, mem):
        self.owner = owner
        self.pending = []
        self.last_due = {}
        self.order = 0
        self.arrived = Event()
        self.sender = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self.sender is not None:
                self.sender.cancel()
                self.sender = None
            self.pending = []
            self.last_due = {}
        elif self.sender is None:
            self.sender = cocotb.start_soon(self._send())

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            arid = int(ar.arid)
            due = self.owner.clock.now + self.owner.read_latency
            if self.owner.read_jitter:
                due += self.owner.rng.randrange(self.owner.read_jitter + 1)
            due = max(due, self.last_due.get(arid, 0))
            self.last_due[arid] = due
            self.order += 1
            self.pending.append((due, self.order, ar))
            self.owner.monitor.read_issued(ar)
            self.arrived.set()

    async def _send(self):
        while True:
            if not self.pending:
                self.arrived.clear()
                await self.arrived.wait()
                continue
            self.pending.sort(key=lambda item: (item[0], item[1]))
            due, _, ar = self.pending[0]
            if due > self.owner.clock.now:
                await RisingEdge(self.clock)
                continue
            self.pending.pop(0)
            word = int(ar.araddr) // BEAT * BEAT
            length = int(ar.arlen) + 1
            for beat in range(length):
                address = word + beat * BEAT
                r = self.r_channel._transaction_obj()
                r.rid = int(ar.arid)
                r.rlast = beat == length - 1
                r.rresp = region_response(address, self.owner.read_errors)
                data = bytes(BEAT) if r.rresp else self.mem[address : address + BEAT]
                r.rdata = int.from_bytes(data, "little")
                await self.r_channel.send(r)


class ErrorWrite(AxiRamWrite):
    """Writes with strobes; a burst that touches an error region gets that region's response."""

    def __init__(self, owner, bus, clock, reset, mem):
        self.owner = owner
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            self.owner.monitor.write_issued(aw)
            word = int(aw.awaddr) // BEAT * BEAT
            length = int(aw.awlen) + 1
            resp = AxiResp.OKAY
            for beat in range(length):
                w = await self.w_channel.recv()
                address = word + beat * BEAT
                assert int(w.wlast) == (beat == length - 1), "WLAST out of place"
                strobe = int(w.wstrb)
                error = region_response(address, self.owner.write_errors)
                if error:
                    resp = error
                    continue
                data = int(w.wdata).to_bytes(BEAT, "little")
                for lane in range(BEAT):
                    if strobe >> lane & 1:
                        self.mem[address + lane : address + lane + 1] = data[lane : lane + 1]
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = resp
            await self.b_channel.send(b)


class Monitor:
    """Bus rules that the cocotbext-axi models do not check themselves."""

    def __init__(self, dut, clock, max_reads, max_writes):
        self.dut = dut
        self.clock = clock
        self.max_reads = max_reads
        self.max_writes = max_writes
        self.reads = 0
        self.writes = 0
        self.peak_reads = 0
        self.peak_writes = 0
        self.read_bursts = []
        self.write_bursts = []
        self.errors = []
        self.running = True
        cocotb.start_soon(self._watch())

    def reset(self):
        self.reads = 0
        self.writes = 0

    def _check_burst(self, kind, burst_id, address, length, size, burst):
        if size != 4 or burst != 1:
            self.errors.append(f"{kind} burst with size {size} type {burst}")
        if length > 16:
            self.errors.append(f"{kind} burst of {length} beats")
        if address % PAGE + length * BEAT > PAGE:
            self.errors.append(f"{kind} burst at {address:#x} of {length} beats crosses 4 KB")
        if burst_id > 2:
            self.errors.append(f"{kind} burst with ID {burst_id}")

    def read_issued(self, ar):
        length = int(ar.arlen) + 1
        self._check_burst("read", int(ar.arid), int(ar.araddr), length, int(ar.arsize), int(ar.arburst))
        self.read_bursts.append((self.clock.now, int(ar.arid), int(ar.araddr), length))

    def write_issued(self, aw):
        length = int(aw.awlen) + 1
        self._check_burst("write", int(aw.awid), int(aw.awaddr), length, int(aw.awsize), int(aw.awburst))
        self.write_bursts.append((self.clock.now, int(aw.awid), int(aw.awaddr), length))

    async def _watch(self):
        dut = self.dut
        in_burst = False
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                in_burst = False
                self.reset()
                continue
            if int(dut.m_axi_rvalid.value) and not int(dut.m_axi_rready.value):
                self.errors.append(f"cycle {self.clock.now}: RREADY low while RVALID is high")
            wvalid = int(dut.m_axi_wvalid.value)
            if in_burst and not wvalid:
                self.errors.append(f"cycle {self.clock.now}: WVALID dropped inside a burst")
            if wvalid and int(dut.m_axi_wready.value):
                in_burst = not int(dut.m_axi_wlast.value)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.reads += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.reads -= 1
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.writes += 1
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.writes -= 1
            self.peak_reads = max(self.peak_reads, self.reads)
            self.peak_writes = max(self.peak_writes, self.writes)
            if self.reads > self.max_reads:
                self.errors.append(f"cycle {self.clock.now}: {self.reads} read bursts outstanding")
            if self.writes > self.max_writes:
                self.errors.append(f"cycle {self.clock.now}: {self.writes} write bursts outstanding")


class DmaMemory(Memory):
    def __init__(self, dut, clock, seed, max_reads=8, max_writes=4):
        super().__init__(size=2**48)
        self.clock = clock
        self.rng = random.Random(seed)
        self.read_latency = 0
        self.read_jitter = 0
        self.read_errors = []
        self.write_errors = []
        self.monitor = Monitor(dut, clock, max_reads, max_writes)
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.read_if = LatencyRead(self, bus.read, dut.clk, dut.rst_n, self.mem)
        self.write_if = ErrorWrite(self, bus.write, dut.clk, dut.rst_n, self.mem)

    def channels(self):
        return [
            self.write_if.aw_channel,
            self.write_if.w_channel,
            self.write_if.b_channel,
            self.read_if.ar_channel,
            self.read_if.r_channel,
        ]

    def backpressure(self, probability):
        for channel in self.channels():
            if probability > 0:
                channel.set_pause_generator(pauses(random.Random(self.rng.random()), probability))
            else:
                channel.clear_pause_generator()
