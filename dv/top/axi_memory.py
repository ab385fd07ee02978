"""AXI4 memory on the block's manager port, built on cocotbext-axi's AxiRam."""

from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiResp
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

BEAT = 16


def random_pause(rng, probability):
    """Pause generator for cocotbext-axi channels: stalls each cycle with the given probability."""
    while True:
        yield rng.random() < probability


def _overlaps(start, length, ranges):
    return any(start < high and low < start + length for low, high in ranges)


class Cycles:
    """Cycle count of one clock, read from simulation time."""

    def __init__(self, clock, period_ns):
        self.clock = clock
        self.period_ns = period_ns

    @property
    def now(self):
        return int(get_sim_time(unit="ns") // self.period_ns)

    async def wait_until(self, cycle):
        remaining = cycle - self.now
        if remaining > 0:
            await ClockCycles(self.clock, remaining)


class _LatencyRead(AxiRamRead):
    """Read side with a fixed latency from AR to the first beat, kept in order per ARID.

    Bursts of different IDs may overtake each other, so a slow region on one client
    does not hold back the others.
    """

    def __init__(self, owner, bus, clock, reset, mem):
        self.owner = owner
        self._queues = {}
        self._arrived = Event()
        self._respond_cr = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._respond_cr is not None:
                self._respond_cr.cancel()
                self._respond_cr = None
            self._queues = {}
        elif self._respond_cr is None:
            self._respond_cr = cocotb.start_soon(self._respond())

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            address = int(ar.araddr)
            delay = self.owner.read_latency + self.owner.extra_latency(address)
            queue = self._queues.setdefault(int(ar.arid), deque())
            queue.append((self.owner.cycles.now + delay, ar))
            self._arrived.set()

    def _next_burst(self):
        heads = [(queue[0][0], arid) for arid, queue in self._queues.items() if queue]
        if not heads:
            return None
        due, arid = min(heads)
        return due, self._queues[arid]

    async def _respond(self):
        while True:
            picked = self._next_burst()
            if picked is None:
                self._arrived.clear()
                await self._arrived.wait()
                continue
            due, queue = picked
            if due > self.owner.cycles.now:
                await self.owner.cycles.wait_until(due)
                continue
            _, ar = queue.popleft()
            await self._send_burst(ar)

    async def _send_burst(self, ar):
        arid = int(ar.arid)
        word = (int(ar.araddr) // BEAT) * BEAT
        length = int(ar.arlen) + 1
        for beat in range(length):
            address = word + beat * BEAT
            r = self.r_channel._transaction_obj()
            r.rid = arid
            r.rlast = beat == length - 1
            if _overlaps(address, BEAT, self.owner.read_errors):
                decode_error = _overlaps(address, BEAT, self.owner.decode_errors)
                r.rresp = AxiResp.DECERR if decode_error else AxiResp.SLVERR
                r.rdata = 0
            else:
                r.rresp = AxiResp.OKAY
                r.rdata = int.from_bytes(self.mem[address : address + BEAT], "little")
            await self.r_channel.send(r)


class _DelayedWrite(AxiRamWrite):
    """Write side that holds every B response for a set number of cycles after the last beat."""

    def __init__(self, owner, bus, clock, reset, mem):
        self.owner = owner
        self._responses = deque()
        self._arrived = Event()
        self._respond_cr = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._respond_cr is not None:
                self._respond_cr.cancel()
                self._respond_cr = None
            self._responses.clear()
        elif self._respond_cr is None:
            self._respond_cr = cocotb.start_soon(self._respond())

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            word = (int(aw.awaddr) // BEAT) * BEAT
            failed = False
            for beat in range(int(aw.awlen) + 1):
                w = await self.w_channel.recv()
                address = word + beat * BEAT
                strobe = int(w.wstrb)
                for hook in self.owner.write_hooks:
                    hook(int(aw.awid), address, strobe)
                if strobe and _overlaps(address, BEAT, self.owner.write_errors):
                    failed = True
                    continue
                # unknown bits are legal only in byte lanes without strobe
                bits = str(w.wdata)
                for lane in range(BEAT):
                    if strobe >> lane & 1:
                        text = bits[8 * (BEAT - 1 - lane) : 8 * (BEAT - lane)]
                        if set(text) - {"0", "1"}:
                            self.owner.errors.append(f"write of unknown data to {address + lane:#x}")
                            text = "0" * 8
                        self.mem[address + lane : address + lane + 1] = bytes([int(text, 2)])
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = AxiResp.SLVERR if failed else AxiResp.OKAY
            self._responses.append((self.owner.cycles.now + self.owner.write_response_delay, b))
            self._arrived.set()

    async def _respond(self):
        while True:
            if not self._responses:
                self._arrived.clear()
                await self._arrived.wait()
                continue
            due, b = self._responses[0]
            await self.owner.cycles.wait_until(due)
            self._responses.popleft()
            await self.b_channel.send(b)


class KlMemory(Memory):
    """Sparse 48-bit memory with read latency, delayed write responses, error regions and backpressure."""

    def __init__(self, dut, clock, reset, cycles, prefix="m_axi"):
        super().__init__(size=2**48)
        self.cycles = cycles
        self.read_latency = 0
        self.write_response_delay = 0
        self.read_errors = []
        # the part of read_errors that answers DECERR instead of SLVERR
        self.decode_errors = []
        self.write_errors = []
        self.slow_regions = []
        self.errors = []
        # called with (awid, beat address, wstrb) for every write beat
        self.write_hooks = []
        bus = AxiBus.from_prefix(dut, prefix)
        self.read_if = _LatencyRead(self, bus.read, clock, reset, self.mem)
        self.write_if = _DelayedWrite(self, bus.write, clock, reset, self.mem)

    def extra_latency(self, address):
        return sum(delay for low, high, delay in self.slow_regions if low <= address < high)

    def channels(self):
        return {
            "aw": self.write_if.aw_channel,
            "w": self.write_if.w_channel,
            "b": self.write_if.b_channel,
            "ar": self.read_if.ar_channel,
            "r": self.read_if.r_channel,
        }

