"""Protocol checkers for the register port and the AXI4 manager port of the block."""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

BEAT = 16
MAX_BEATS = 16
MAX_READS = 8
MAX_WRITES = 4
READ_IDS = (0, 1, 2)
WRITE_IDS = (0, 1, 2)
RESET_QUIET_CYCLES = 2

ID_CPL = 0


def _value(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


def _bit(handle):
    # the raw string read skips building a Logic object, which is most of the cost of a sample
    text = handle._handle.get_signal_val_binstr()
    return 1 if text == "1" else 0 if text == "0" else None


class _Channel:
    """Valid/ready pair with the payload that must hold while valid waits for ready."""

    def __init__(self, dut, name, valid, ready, payload):
        self.name = name
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.payload = [getattr(dut, signal) for signal in payload]
        self.payload_names = payload
        self.waiting = None

    def sample(self):
        valid = _bit(self.valid)
        if valid == 0 and self.waiting is None:
            return 0, None
        return valid, _bit(self.ready)

    def fields(self):
        return dict(zip(self.payload_names, (_value(signal) for signal in self.payload)))


class AxiChecker:
    """Samples both AXI ports on every rising edge and records every rule that is broken."""

    def __init__(self, dut, cycles, log):
        self.dut = dut
        self.cycles = cycles
        self.log = log
        self.errors = []
        self.seen_reset = False
        self.cycles_since_reset = 0

        self.ar = _Channel(dut, "AR", "m_axi_arvalid", "m_axi_arready",
                           ["m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst",
                            "m_axi_arlock", "m_axi_arcache", "m_axi_arprot"])
        self.aw = _Channel(dut, "AW", "m_axi_awvalid", "m_axi_awready",
                           ["m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst",
                            "m_axi_awlock", "m_axi_awcache", "m_axi_awprot"])
        self.w = _Channel(dut, "W", "m_axi_wvalid", "m_axi_wready", ["m_axi_wdata", "m_axi_wstrb", "m_axi_wlast"])
        self.r = _Channel(dut, "R", "m_axi_rvalid", "m_axi_rready", ["m_axi_rid", "m_axi_rresp", "m_axi_rlast"])
        self.b = _Channel(dut, "B", "m_axi_bvalid", "m_axi_bready", ["m_axi_bid", "m_axi_bresp"])
        self.lite_b = _Channel(dut, "AXI-Lite B", "s_axil_bvalid", "s_axil_bready", ["s_axil_bresp"])
        self.lite_r = _Channel(dut, "AXI-Lite R", "s_axil_rvalid", "s_axil_rready", ["s_axil_rdata", "s_axil_rresp"])
        self.lite_ready = [dut.s_axil_awready, dut.s_axil_wready, dut.s_axil_arready]
        self.manager_ready = [dut.m_axi_rready, dut.m_axi_bready]

        self._reset_counts()
        self.cpl_responses = 0
        self.cpl_response_cycles = []
        self.read_done_hooks = []
        self.write_done_hooks = []
        self.ar_hooks = []
        self.aw_hooks = []
        self.r_beat_hooks = []
        self.reset_hooks = []
        cocotb.start_soon(self._run())

    def _reset_counts(self):
        self.reads = {arid: deque() for arid in range(16)}
        self.outstanding_reads = 0
        self.writes = deque()
        self.write_ids = {awid: 0 for awid in range(16)}
        self.outstanding_writes = 0
        self.w_lengths = deque()
        self.w_beat = 0
        self.w_in_burst = False
        self.last_quiet_cycle = self.cycles.now
        for channel in (self.ar, self.aw, self.w, self.r, self.b, self.lite_b, self.lite_r):
            channel.waiting = None

    def error(self, message):
        text = f"cycle {self.cycles.now}: {message}"
        if len(self.errors) < 50:
            self.log.error("AXI check: %s", text)
        self.errors.append(text)

    @property
    def quiet(self):
        return self.outstanding_reads == 0 and self.outstanding_writes == 0

    async def _run(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            reset = _bit(self.dut.rst_n)
            if reset != 1:
                self.seen_reset = True
                self.cycles_since_reset = 0
                self._reset_counts()
                for hook in self.reset_hooks:
                    hook()
                self._check_reset_quiet()
                continue
            if not self.seen_reset:
                continue
            self.cycles_since_reset += 1
            if self.cycles_since_reset <= RESET_QUIET_CYCLES:
                self._check_reset_quiet()
            self._sample()
            if self.quiet:
                self.last_quiet_cycle = self.cycles.now

    def _check_reset_quiet(self):
        handles = self.lite_ready + self.manager_ready
        handles += [self.lite_b.valid, self.lite_r.valid, self.ar.valid, self.aw.valid, self.w.valid]
        for handle in handles:
            if _bit(handle) != 0:
                self.error(f"{handle._name} is not 0 during reset or within {RESET_QUIET_CYCLES} cycles after it")

    def _stable(self, channel):
        valid, ready = channel.sample()
        if valid is None or (valid and ready is None):
            self.error(f"{channel.name} valid or ready is unknown")
            return None, None, None
        fields = channel.fields() if valid else None
        if valid and any(value is None for name, value in fields.items() if not name.endswith("data")):
            self.error(f"{channel.name} has unknown control bits while valid: {fields}")
            channel.waiting = None
            return 0, 0, None
        if channel.waiting is not None:
            if not valid:
                self.error(f"{channel.name} valid dropped before ready")
            elif fields != channel.waiting:
                self.error(f"{channel.name} payload changed while waiting: {channel.waiting} -> {fields}")
        channel.waiting = fields if valid and not ready else None
        return valid, ready, fields

    def _sample(self):
        for channel in (self.lite_b, self.lite_r):
            valid, ready, fields = self._stable(channel)
            if valid and ready:
                response = fields.get("s_axil_bresp", fields.get("s_axil_rresp"))
                if response != 0:
                    self.error(f"{channel.name} response {response} is not OKAY")

        valid, ready, fields = self._stable(self.ar)
        if valid and ready:
            self._address("AR", fields, "ar", READ_IDS)
            beats = fields["m_axi_arlen"] + 1
            self.reads[fields["m_axi_arid"]].append([beats, fields["m_axi_araddr"], False, beats])
            self.outstanding_reads += 1
            if self.outstanding_reads > MAX_READS:
                self.error(f"{self.outstanding_reads} read bursts outstanding, limit {MAX_READS}")
            for hook in self.ar_hooks:
                hook(fields["m_axi_arid"], fields["m_axi_araddr"], beats, self.cycles.now)

        valid, ready, fields = self._stable(self.aw)
        if valid and ready:
            self._address("AW", fields, "aw", WRITE_IDS)
            self.writes.append(fields["m_axi_awlen"] + 1)
            self.write_ids[fields["m_axi_awid"]] += 1
            self.outstanding_writes += 1
            if self.outstanding_writes > MAX_WRITES:
                self.error(f"{self.outstanding_writes} write bursts outstanding, limit {MAX_WRITES}")
            for hook in self.aw_hooks:
                hook(fields["m_axi_awid"], fields["m_axi_awaddr"], fields["m_axi_awlen"] + 1, self.cycles.now)

        self._write_data()
        self._read_data()
        self._write_response()

    def _address(self, name, fields, prefix, ids):
        burst_id = fields[f"m_axi_{prefix}id"]
        address = fields[f"m_axi_{prefix}addr"]
        beats = fields[f"m_axi_{prefix}len"] + 1
        if burst_id not in ids:
            self.error(f"{name} ID {burst_id} is not one of {ids}")
        if beats > MAX_BEATS:
            self.error(f"{name} burst of {beats} beats")
        if fields[f"m_axi_{prefix}size"] != 4 or fields[f"m_axi_{prefix}burst"] != 1:
            self.error(f"{name} size {fields[f'm_axi_{prefix}size']} burst {fields[f'm_axi_{prefix}burst']}")
        if fields[f"m_axi_{prefix}lock"] != 0 or fields[f"m_axi_{prefix}cache"] != 3 or fields[f"m_axi_{prefix}prot"] != 0:
            self.error(f"{name} lock, cache or prot not 0, 3, 0: {fields}")
        start = address & ~(BEAT - 1)
        if (start & 0xFFF) + beats * BEAT > 0x1000:
            self.error(f"{name} burst at {address:#x} of {beats} beats crosses 4 KB")

    def _write_data(self):
        valid, ready, fields = self._stable(self.w)
        if self.w_in_burst and not valid:
            self.error("WVALID dropped inside a burst")
        if not (valid and ready):
            return
        strobe = fields["m_axi_wstrb"]
        last = fields["m_axi_wlast"]
        first = self.w_beat == 0
        expected = self.writes[len(self.w_lengths)] if len(self.writes) > len(self.w_lengths) else None
        self.w_beat += 1
        self.w_in_burst = not last
        if expected is not None and (self.w_beat == expected) != bool(last):
            self.error(f"WLAST {last} on beat {self.w_beat} of a {expected}-beat burst")
        run = strobe & -strobe
        contiguous = strobe != 0 and (strobe + run) & strobe == 0
        if not contiguous:
            self.error(f"WSTRB {strobe:#06x} is not one run of bytes")
        elif not first and strobe & 1 == 0:
            self.error(f"WSTRB {strobe:#06x} of a later beat does not start at byte 0")
        elif not last and strobe >> 15 & 1 == 0:
            self.error(f"WSTRB {strobe:#06x} of an earlier beat does not reach byte 15")
        if last:
            self.w_lengths.append(self.w_beat)
            self.w_beat = 0

    def _read_data(self):
        valid, ready, fields = self._stable(self.r)
        if valid and not ready:
            self.error("RREADY low while RVALID is high")
        if not (valid and ready):
            return
        queue = self.reads[fields["m_axi_rid"]]
        if not queue:
            self.error(f"R beat with ID {fields['m_axi_rid']} and no burst outstanding")
            return
        burst = queue[0]
        address = (burst[1] & ~(BEAT - 1)) + BEAT * (burst[3] - burst[0])
        burst[0] -= 1
        burst[2] |= fields["m_axi_rresp"] != 0
        for hook in self.r_beat_hooks:
            hook(fields["m_axi_rid"], address, fields["m_axi_rresp"], burst[0] == 0, self.cycles.now)
        if bool(fields["m_axi_rlast"]) != (burst[0] == 0):
            self.error(f"RLAST {fields['m_axi_rlast']} with {burst[0]} beats left")
        if burst[0] == 0 or fields["m_axi_rlast"]:
            queue.popleft()
            self.outstanding_reads -= 1
            for hook in self.read_done_hooks:
                hook(fields["m_axi_rid"], burst[1], burst[3], burst[2], self.cycles.now)

    def _write_response(self):
        valid, ready, fields = self._stable(self.b)
        if not (valid and ready):
            return
        bid = fields["m_axi_bid"]
        if self.write_ids[bid] == 0 or not self.w_lengths:
            self.error(f"B with ID {bid} and no complete write outstanding")
            return
        self.write_ids[bid] -= 1
        length = self.writes.popleft()
        sent = self.w_lengths.popleft()
        if length != sent:
            self.error(f"write burst of {length} beats got {sent} W beats")
        self.outstanding_writes -= 1
        if bid == ID_CPL:
            self.cpl_responses += 1
            self.cpl_response_cycles.append(self.cycles.now)
        for hook in self.write_done_hooks:
            hook(bid, fields["m_axi_bresp"], self.cycles.now)
