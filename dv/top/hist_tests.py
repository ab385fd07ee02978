"""Top-level tests of the decode-outcome histograms, each a pyuvm test class."""

from collections import deque
from dataclasses import dataclass, field

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, First, RisingEdge

from axi_checker import _bit
from env import CoverJobModel, KlEnv
from klmodel import code as codes
from klmodel import decoder, hist, job, ratematch
from klmodel.hist import TimedEvent, TimedWrite, Timeline, WindowRead
from stimulus import frame, llr_bytes, noise_free_llrs, sent_bits
from top_tests import CLEAN_EBN0, TIMEOUT_US, KlBaseTest, non_converging_llrs

ID_CPL = 0
ID_DECODED = 1
BEAT = 16
BUSY_POLLS = 200
QUIET_CYCLES = 1500
HOLD_CYCLES = 40_000
BACK_TO_BACK_GAP = 8


class HistJobModel(CoverJobModel):
    """The job model, with the kind of each decode's load attached to its result."""

    def run(self, submission):
        desc = submission.descriptor
        kind = hist.load_kind(self.harq, desc) if desc.op == job.DECODE else None
        result = super().run(submission)
        result.hist_kind = kind
        return result


@dataclass
class LiteRead:
    register: int
    accepted: int
    first_valid: int = None
    answered: int = None
    data: int = None


@dataclass
class LiteWrite:
    register: int
    data: int
    strobe: int
    accepted: int
    answered: int = None


@dataclass
class PortEpoch:
    """What the ports showed from one rise of rst_n to the next reset."""

    reset_rise: int
    reads: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    record_aws: dict = field(default_factory=dict)
    output_aws: list = field(default_factory=list)


class PortLog:
    """Cycle of every register access and every record and output AW, split at each reset.

    The protocol checker reports handshakes only, so this log also keeps the cycle in which
    a record's AWVALID first rose, which bounds when its event is counted.
    """

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.dut = dut
        self.epochs = []
        self.epoch = None
        self._in_reset = True
        cocotb.start_soon(self._run())

    def _restart(self, now):
        self.epoch = PortEpoch(now)
        self.epochs.append(self.epoch)
        self._ars = deque()
        self._aws = deque()
        self._ws = deque()
        self._unanswered = deque()
        self._record_first = None

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            if _bit(dut.rst_n) != 1:
                self._in_reset = True
                continue
            now = self.env.cycles.now
            if self._in_reset:
                self._in_reset = False
                self._restart(now)
            self._sample(now)

    def _sample(self, now):
        dut = self.dut
        epoch = self.epoch
        if _bit(dut.s_axil_arvalid) and _bit(dut.s_axil_arready):
            self._ars.append(LiteRead(int(dut.s_axil_araddr.value) & ~3, now))
        if _bit(dut.s_axil_rvalid) and self._ars:
            read = self._ars[0]
            if read.first_valid is None:
                read.first_valid = now
            if _bit(dut.s_axil_rready):
                read.answered = now
                read.data = int(dut.s_axil_rdata.value)
                epoch.reads.append(self._ars.popleft())

        if _bit(dut.s_axil_awvalid) and _bit(dut.s_axil_awready):
            self._aws.append((int(dut.s_axil_awaddr.value) & ~3, now))
        if _bit(dut.s_axil_wvalid) and _bit(dut.s_axil_wready):
            self._ws.append((int(dut.s_axil_wdata.value), int(dut.s_axil_wstrb.value), now))
        while self._aws and self._ws:
            (register, address_cycle), (data, strobe, data_cycle) = self._aws.popleft(), self._ws.popleft()
            write = LiteWrite(register, data, strobe, max(address_cycle, data_cycle))
            epoch.writes.append(write)
            self._unanswered.append(write)
        if _bit(dut.s_axil_bvalid) and _bit(dut.s_axil_bready) and self._unanswered:
            self._unanswered.popleft().answered = now

        if _bit(dut.m_axi_awvalid):
            if self._record_first is None:
                self._record_first = now
            if _bit(dut.m_axi_awready):
                awid = int(dut.m_axi_awid.value)
                address = int(dut.m_axi_awaddr.value)
                if awid == ID_CPL:
                    epoch.record_aws.setdefault(address, []).append(self._record_first)
                elif awid == ID_DECODED:
                    epoch.output_aws.append((now, address, int(dut.m_axi_awlen.value) + 1))
                self._record_first = None


class HistEnv(KlEnv):
    def connect_phase(self):
        super().connect_phase()
        self.model = HistJobModel(self.memory)

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        self.ports = PortLog(self)


def exact_llrs(code, rv, iterations, ok, offset, rng, points=(4.0, 3.0, 2.5, 2.0)):
    """LLR bytes of a frame that the model ends after exactly this many iterations, OK or failing."""
    e_bits = code.buf_len
    if ok and iterations == 1:
        _, word, _ = frame(code, rv, e_bits, CLEAN_EBN0, rng)
        return llr_bytes(noise_free_llrs(sent_bits(code, rv, e_bits, word)), rng)
    if not ok:
        return non_converging_llrs(code, rv, e_bits, iterations, offset, rng)
    for _ in range(400):
        ebn0 = points[int(rng.integers(len(points)))]
        _, _, data = frame(code, rv, e_bits, ebn0, rng)
        soft = ratematch.to_soft(code, ratematch.rx(code, rv, data))
        _, used, weight = decoder.decode(code, soft, iterations, offset)
        if used[0] == iterations and weight[0] == 0:
            return data
    raise AssertionError(f"no {code.name} frame found that converges in exactly {iterations} iterations")


class HistBaseTest(KlBaseTest):
    """Runs scenario(), waits for every record, reads every bin of the used codes and checks all window reads."""

    backpressure = 0.1
    code_names = ("n192_r12",)

    def build_phase(self):
        self.env = HistEnv("env", self)
        self.failure = None
        self.next_tag = 1
        self.code_index = {}
        self.irq_seen = 0
        self.readers = []
        self.stop_reading = False
        self.extra_codes = ()

    @property
    def clk(self):
        return self.env.dut.clk

    @property
    def used_codes(self):
        return sorted(set(self.code_index.values()) | set(self.extra_codes))

    async def body(self):
        await self.wait_hist_idle()
        await self.scenario()
        await self.wait_for_completions()
        await self.stop_readers()
        await self.readout()

    async def scenario(self):
        raise NotImplementedError

    # register helpers
    async def set_ctrl(self, enable=True, filter_mode=hist.FILTER_ALL, read_clear=False):
        await self.write(hist.HIST_CTRL, hist.ctrl_value(enable, filter_mode, read_clear))

    async def wait_hist_idle(self):
        for _ in range(BUSY_POLLS):
            if not (await self.read(job.STATUS)) & hist.STATUS_HIST_BUSY:
                return
        raise AssertionError(f"STATUS.HIST_BUSY still set after {BUSY_POLLS} reads")

    async def readout(self, codes_to_read=None, check=True):
        await self.wait_hist_idle()
        await ClockCycles(self.clk, 2 * hist.EVENT_COUNT_CYCLES)
        for code in codes_to_read or self.used_codes:
            for bin_number in range(hist.BINS):
                await self.read(hist.address(code, bin_number))
        if check:
            self.check_epoch()

    # background window reads straight on the port, so that they can follow each other closely
    def start_reader(self, registers, gap=(0, 0)):
        self.stop_reading = False
        task = cocotb.start_soon(self._reader(list(registers), gap))
        self.readers.append(task)

    async def _reader(self, registers, gap):
        axil = self.env.axil
        while not self.stop_reading:
            register = registers[int(self.rng.integers(len(registers)))]
            await axil.read(register, 4)
            if gap[1]:
                await ClockCycles(self.clk, int(self.rng.integers(gap[0], gap[1] + 1)))

    async def stop_readers(self):
        self.stop_reading = True
        for task in self.readers:
            await task
        self.readers = []

    # holding completions
    async def hold_records(self):
        await self.write(job.CPL_CTRL, 0)

    async def wait_quiet_outputs(self, count):
        """Waits until count decode outputs were written since the call, or no output AW came for a while."""
        epoch = self.env.ports.epoch
        start = len(epoch.output_aws)
        deadline = self.env.cycles.now + HOLD_CYCLES
        last_seen, last_change = start, self.env.cycles.now
        while self.env.cycles.now < deadline:
            await ClockCycles(self.clk, 100)
            seen = len(epoch.output_aws)
            if seen != last_seen:
                last_seen, last_change = seen, self.env.cycles.now
            if seen - start >= count or self.env.cycles.now - last_change > QUIET_CYCLES:
                return seen - start
        return len(epoch.output_aws) - start

    async def near_next_output(self, limit):
        """Waits for the next decode output AW and then a few cycles, so a register write lands near a record."""
        seen = Event()

        def hook(awid, address, beats, cycle):
            if awid == ID_DECODED:
                seen.set()

        hooks = self.env.checker.checker.aw_hooks
        hooks.append(hook)
        await First(seen.wait(), ClockCycles(self.clk, limit))
        hooks.remove(hook)
        await ClockCycles(self.clk, int(self.rng.integers(1, 24)))

    # checking
    def check_epoch(self, epoch=None, records=None):
        """Builds the events of every record taken so far and checks every window read of the epoch."""
        epoch = epoch or self.env.ports.epoch
        records = self.env.scoreboard.records if records is None else records
        line, problems = self.timeline(epoch, records)
        problems += line.check()
        self.count_cover(epoch, line)
        self.report(epoch, line)
        if problems:
            for problem in problems[:20]:
                self.logger.error(f"histogram: {problem}")
            raise AssertionError(f"{len(problems)} histogram problems, first: {problems[0]}")

    def timeline(self, epoch, records):
        line = Timeline(epoch.reset_rise)
        problems = []
        accesses = sorted(epoch.reads + epoch.writes, key=lambda access: access.accepted)

        for write in epoch.writes:
            acts_last = write.accepted + 1
            for other in accesses:
                if other is write or other.accepted > write.accepted:
                    continue
                if other.answered is None or other.answered >= write.accepted:
                    answered = other.answered if other.answered is not None else write.accepted + 1000
                    acts_last = max(acts_last, answered + 1)
            timed = TimedWrite(write.register, write.data, write.strobe, write.accepted, write.accepted + 1, acts_last)
            if write.register == hist.HIST_CTRL:
                line.add_ctrl(timed)
            elif write.register == hist.HIST_CLEAR:
                line.add_clear(timed)

        for read in epoch.reads:
            reached_by = min(read.accepted + hist.READ_ANSWER_CYCLES, read.first_valid)
            if read.register == job.STATUS and not read.data & hist.STATUS_HIST_BUSY:
                line.busy_ended_by(read.accepted, reached_by)

        self.events = self.timed_events(epoch, line, records, problems)
        for timed in self.events:
            line.add_event(timed)

        for read in epoch.reads:
            reached_by = min(read.accepted + hist.READ_ANSWER_CYCLES, read.first_valid)
            if hist.window(read.register) is not None:
                if read.first_valid - read.accepted > hist.READ_ANSWER_CYCLES:
                    problems.append(f"window read of {read.register:#05x} accepted at cycle {read.accepted} "
                                    f"answered {read.first_valid - read.accepted} cycles later, at most "
                                    f"{hist.READ_ANSWER_CYCLES} allowed")
                line.add_read(WindowRead(read.register, read.accepted, reached_by, read.data))
            elif read.register == hist.HIST_CTRL:
                expected = line.ctrl_before(read.accepted)
                if read.data != expected:
                    problems.append(f"HIST_CTRL read at cycle {read.accepted} returned {read.data:#x}, "
                                    f"expected {expected:#x} (the value of the last write accepted before it)")
            elif read.register == hist.HIST_CLEAR and read.data != 0:
                problems.append(f"HIST_CLEAR read at cycle {read.accepted} returned {read.data:#x}, expected 0")
        problems += self.check_busy(epoch, line)
        return line, problems

    def timed_events(self, epoch, line, records, problems):
        software = self.env.software
        size_log2 = software.cpl_size_log2
        pending = {}
        for jobs, alternatives in self.env.scoreboard.groups:
            for position, item in enumerate(jobs):
                sub = item.submission
                tag = 0 if sub.desc_error else sub.descriptor.tag
                pending.setdefault((sub.ring, sub.index, tag), []).append((item, alternatives[0][position]))
        cpl_ctrl = [write for write in epoch.writes if write.register == job.CPL_CTRL and write.strobe & 1]

        events = []
        for position, record in enumerate(records):
            candidates = pending.get((record.ring, record.index, record.tag))
            if not candidates:
                continue
            item, expected = candidates.pop(0)
            desc = item.submission.descriptor
            event = hist.event_of(desc, expected.record, getattr(expected, "hist_kind", None))
            if event is None:
                continue
            address = software.cpl_base + job.CPL_BYTES * (position % (1 << size_log2))
            lap = position >> size_log2
            aws = epoch.record_aws.get(address, [])
            if lap >= len(aws):
                problems.append(f"no AW seen for record {position} ({record})")
                continue
            aw_first = aws[lap]
            earliest = self.record_earliest(epoch, item, cpl_ctrl, aw_first)
            label = f"tag {desc.tag} {event.kind} AW {aw_first}"
            events.append(TimedEvent(event, earliest, aw_first - 1, line.deadline(aw_first), label))
            events[-1].desc = desc
            events[-1].aw_first = aw_first
        return events

    @staticmethod
    def record_earliest(epoch, item, cpl_ctrl, aw_first):
        """A record is started after its job's first output AW, and not while the completion ring is disabled."""
        desc = item.submission.descriptor
        low, high = desc.out_addr, desc.out_addr + item.out_length
        earliest = epoch.reset_rise
        for cycle, address, beats in epoch.output_aws:
            start = address & ~(BEAT - 1)
            if cycle < aw_first and start < high and low < start + BEAT * beats:
                earliest = cycle + 1
                break
        disabled_at = None
        for write in cpl_ctrl:
            if write.accepted >= aw_first:
                break
            if not write.data & 1:
                disabled_at = write.accepted
            elif disabled_at is not None:
                if disabled_at < earliest <= write.accepted:
                    earliest = write.accepted + 1
                disabled_at = None
        return earliest

    @staticmethod
    def pass_cycles(write):
        return hist.WORDS_PER_CODE * bin(write.value).count("1")

    def check_busy(self, epoch, line):
        """HIST_BUSY must read 1 while a pass must still run: 16 cycles a code from the cycle it acts."""
        problems = []
        passes = [(epoch.reset_rise, hist.RESET_CLEAR_CYCLES, "reset")]
        passes += [(write.acts_first, self.pass_cycles(write), f"HIST_CLEAR {write.value:#x}") for write in line.clears]
        for read in epoch.reads:
            if read.register != job.STATUS or read.data & hist.STATUS_HIST_BUSY:
                continue
            for start, length, name in passes:
                if start < read.accepted and read.accepted + 1 < start + length:
                    problems.append(f"STATUS read at cycle {read.accepted} has HIST_BUSY 0, but the {name} pass "
                                    f"from cycle {start} takes at least {length} cycles")
        return problems

    def report(self, epoch, line):
        last = {}
        for read in epoch.reads:
            if hist.window(read.register) is not None:
                last[hist.window(read.register)] = read.data
        for code in sorted({place[0] for place in last}):
            row = [f"{bin_number}:{last[(code, bin_number)]}" for bin_number in range(hist.BINS)
                   if last.get((code, bin_number))]
            self.logger.info(f"histogram code {code} last reads: {' '.join(row) or 'all 0'}")
        window_reads = [read for read in line.reads if read.place is not None and read.place[1]]
        single = sum(1 for read in window_reads if self.single_value(line, read))
        self.logger.info(f"histogram: {len(self.events)} events, {len(line.reads)} window reads "
                         f"({single} of {len(window_reads)} outside bin 0 with one legal value), "
                         f"{len(line.ctrl_writes)} HIST_CTRL and {len(line.clears)} HIST_CLEAR writes")

    @staticmethod
    def single_value(line, read):
        bounds = line.bounds(*read.place, read)
        return bounds.certain == bounds.possible

    # cover points, from the port log and the model's events
    def count_cover(self, epoch, line):
        cover = self.env.cover
        events = self.events
        reads = [read for read in line.reads if read.place is not None]

        final = {}
        for read in reads:
            final[read.place] = read
        exact = {}
        for place, read in final.items():
            bounds = line.bounds(*place, read)
            if bounds.certain == bounds.possible and not read.read_clear:
                exact[place] = read.value
        counted_codes = {code for (code, bin_number), value in exact.items() if value}
        for code in counted_codes:
            ok_bins = [bin_number for bin_number in range(1, hist.FAIL_BIN) if exact.get((code, bin_number))]
            if len(ok_bins) >= 3:
                cover.hit("hist_iteration_bins_3")
            if exact.get((code, hist.FAIL_BIN)):
                cover.hit("hist_fail_bin")
        if len(counted_codes) >= 3:
            cover.hit("hist_codes_3")

        for write in line.ctrl_writes:
            changed = write.value & 0x7 != line.ctrl_before(write.accepted) & 0x7
            if changed and any(timed.earliest <= write.accepted <= timed.latest for timed in events):
                cover.hit("hist_ctrl_write_event_in_flight")
        for timed in events:
            certain, possible = line.acceptance(timed)
            values = line.ctrl_in_force(timed.earliest, timed.latest)
            if not possible and all(value & hist.ENABLE for value in values):
                cover.hit("hist_event_filtered_out")
            if timed.desc.combine and timed.event.kind == hist.FIRST and certain == possible:
                if all(value >> hist.FILTER_SHIFT & 3 == hist.FILTER_FIRST for value in values) and certain:
                    cover.hit("hist_combine_as_first_counted")
                if all(value >> hist.FILTER_SHIFT & 3 == hist.FILTER_COMBINED for value in values) and not possible:
                    cover.hit("hist_combine_as_first_filtered")

        for number, write in enumerate(line.clears):
            if any(write.value >> timed.event.code & 1 and timed.earliest <= write.accepted <= timed.latest + 16
                   for timed in events):
                cover.hit("hist_clear_event_in_flight")
            if any(earlier.acts_last < write.accepted < earlier.acts_first + self.pass_cycles(earlier)
                   for earlier in line.clears[:number]):
                cover.hit("hist_clear_during_clear")
            if write.strobe & 0x3 == 0x2 and any(write.value >> timed.event.code & 1 and timed.latest < write.accepted
                                                 for timed in events):
                cover.hit("hist_clear_byte1")
            if any(write.value >> read.place[0] & 1 and write.accepted < read.accepted <= write.accepted + 16
                   for read in reads):
                cover.hit("hist_read_after_clear")

        for read in reads:
            for timed in events:
                if (timed.event.code, timed.event.bin) != read.place:
                    continue
                if timed.earliest < read.reached_by and timed.deadline >= read.accepted:
                    cover.hit("hist_read_clear_race" if read.read_clear else "hist_read_event_race")
                    break

        records = sorted(events, key=lambda timed: timed.aw_first)
        for first, second in zip(records, records[1:]):
            if second.aw_first - first.aw_first > BACK_TO_BACK_GAP or first.event.code != second.event.code:
                continue
            same_counter = first.event.bin == second.event.bin
            same_word = not same_counter and first.event.bin // 2 == second.event.bin // 2
            if not (same_counter or same_word):
                continue
            window_low, window_high = first.aw_first - hist.EVENT_COUNT_CYCLES, second.aw_first + hist.EVENT_COUNT_CYCLES
            if any(read.place[0] == first.event.code and read.place[1] // 2 == first.event.bin // 2
                   and window_low <= read.accepted <= window_high for read in reads):
                cover.hit("hist_back_to_back_counter" if same_counter else "hist_back_to_back_word")

        first = min(epoch.reads, key=lambda read: read.accepted, default=None)
        if first is not None and hist.window(first.register) and first.accepted <= epoch.reset_rise + 4:
            cover.hit("hist_read_first_access_after_reset")
        for read in reads:
            if read.accepted < epoch.reset_rise + hist.RESET_CLEAR_CYCLES:
                if read.place in ((0, 0), (0, 1)):
                    cover.hit("hist_reset_pass_first_word")
                elif read.place in ((15, 30), (15, 31)):
                    cover.hit("hist_reset_pass_last_word")


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HistTrafficTest(HistBaseTest):
    """Random decodes on three codes with failures and several iteration counts, and jobs that are not counted."""

    code_names = ("n192_r12", "n288_r23", "n384_r13")
    frames = 24
    iter_limits = (2, 4)
    points = {"n192_r12": (1.0, 2.0, 3.0, CLEAN_EBN0), "n288_r23": (1.5, 2.5, 3.5, CLEAN_EBN0),
              "n384_r13": (1.0, 2.0, 3.0, CLEAN_EBN0)}

    async def scenario(self):
        await self.set_ctrl()
        watched = [hist.address(code, bin_number) for code in range(3) for bin_number in (1, 2, 3, 4, 31)]
        self.start_reader(watched, gap=(100, 400))

        items = {ring: [] for ring in range(4)}
        used = set()
        for number in range(self.frames):
            index = int(self.rng.integers(len(self.code_names)))
            name = self.code_names[index]
            ring = number % 4
            slot = 8 * ring + index
            combine = int(slot in used and self.rng.random() < 0.5)
            used.add(slot)
            ebn0 = self.points[name][int(self.rng.integers(4))]
            iter_limit = int(self.rng.integers(self.iter_limits[0], self.iter_limits[1] + 1))
            items[ring].append(self.noisy_decode(name, ebn0, rv=int(self.rng.integers(4)), slot=slot,
                                                 combine=combine, iter_limit=iter_limit))

        # an encode, a bad descriptor and a read error count nothing
        code = codes.load("n192_r12")
        items[0].append(self.encode_descriptor(code, self.rng.integers(0, 64, size=code.info_symbols), 1, 600))
        bad, canary = self.noisy_decode("n192_r12", CLEAN_EBN0, slot=7)
        bad.iter_limit = 31
        items[1].append((bad, canary))
        broken = self.noisy_decode("n288_r23", CLEAN_EBN0, slot=15)
        self.read_error(broken[0])
        items[1].append(broken)
        for ring, ring_items in items.items():
            await self.post(ring, ring_items)


@pyuvm.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
class HistTrafficLongTest(HistTrafficTest):
    """The traffic test with 120 decodes, ITER 1 to 8 and the default limit (ITER 0)."""

    frames = 120
    iter_limits = (0, 8)
    ring_size_log2 = 6
    max_cycles = 2_000_000


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HistControlTest(HistBaseTest):
    """HIST_CTRL ENABLE and FILTER changed at random times while NEW and COMBINE decodes complete."""

    frames = 16
    settings = [(True, hist.FILTER_FIRST), (False, hist.FILTER_ALL), (True, hist.FILTER_COMBINED),
                (True, hist.FILTER_ALL_TOO), (False, hist.FILTER_COMBINED), (True, hist.FILTER_ALL)]

    async def scenario(self):
        await self.set_ctrl()
        items = {0: [], 1: []}
        for number in range(self.frames):
            ring = number % 2
            slot = 8 * ring + (number // 2) % 3
            combine = int(number >= 6)
            ebn0 = (2.0, 3.0, CLEAN_EBN0)[int(self.rng.integers(3))]
            items[ring].append(self.noisy_decode("n192_r12", ebn0, rv=number % 4, slot=slot, combine=combine,
                                                 iter_limit=3))
        for ring, ring_items in items.items():
            await self.post(ring, ring_items)

        for number in range(3 * len(self.settings)):
            if len(self.env.scoreboard.records) >= self.env.scoreboard.expected_count:
                break
            if number % 2:
                await self.near_next_output(3000)
            else:
                await ClockCycles(self.clk, int(self.rng.integers(150, 1200)))
            enable, filter_mode = self.settings[number % len(self.settings)]
            value = hist.ctrl_value(enable, filter_mode)
            if number % 3 == 2:
                # the upper bytes hold no field, and a write of byte 1 alone changes nothing
                await self.write(hist.HIST_CTRL, 0xFFFF_FF00 | value, strobe=0x1)
                await self.write(hist.HIST_CTRL, 0xFFFF_FFFF, strobe=0x2)
            else:
                await self.write(hist.HIST_CTRL, value)
            await self.read(hist.HIST_CTRL)
            await self.clear_irq()
            await self.drain()


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HistClearRaceTest(HistBaseTest):
    """HIST_CLEAR of one or both codes at random times in traffic, a clear during a clear, and reads right after."""

    frames = 14
    masks = [(0x0001, 0x1), (0x0200, 0x2), (0x0201, 0x3), (0xFFFF, 0x2), (0xFFFF_0201, 0xF), (0x0200, 0x1)]

    async def configure(self):
        await super().configure()
        # the second code sits in the upper half, so that byte 1 of HIST_CLEAR clears it
        await self.program(9, codes.load("n288_r23"))

    async def scenario(self):
        await self.set_ctrl()
        items = {0: [], 1: []}
        for number in range(self.frames):
            ring = number % 2
            name = ("n192_r12", "n288_r23")[ring]
            ebn0 = (2.5, 3.5, CLEAN_EBN0)[int(self.rng.integers(3))]
            items[ring].append(self.noisy_decode(name, ebn0, rv=number % 4, slot=8 * ring + number % 3,
                                                 iter_limit=int(self.rng.integers(2, 4))))
        for ring, ring_items in items.items():
            await self.post(ring, ring_items)

        for number in range(4 * len(self.masks)):
            if len(self.env.scoreboard.records) >= self.env.scoreboard.expected_count:
                break
            if number % 2:
                await self.near_next_output(3000)
            else:
                await ClockCycles(self.clk, int(self.rng.integers(100, 700)))
            data, strobe = self.masks[number % len(self.masks)]
            reads = [cocotb.start_soon(self.env.axil.read(hist.address(code, bin_number), 4))
                     for code in (0, 9) for bin_number in (1, 2, 3)]
            await self.write(hist.HIST_CLEAR, data, strobe)
            if number % 3 == 1:
                await self.write(hist.HIST_CLEAR, 0x0201)
            await self.read(hist.address(9 if data & 0x0200 else 0, 2))
            await self.read(job.STATUS)
            for task in reads:
                await task
            await self.clear_irq()
            await self.drain()


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HistReadClearTest(HistBaseTest):
    """READ_CLEAR reads of one code's bins back to back while its events arrive, then the totals."""

    frames = 12

    async def scenario(self):
        await self.set_ctrl(read_clear=True)
        self.start_reader([hist.address(0, bin_number) for bin_number in (1, 2, 3, 31)])
        self.start_reader([hist.address(0, bin_number) for bin_number in range(hist.BINS)], gap=(0, 12))
        items = []
        for number in range(self.frames):
            ebn0 = (2.0, 3.0, 4.0, CLEAN_EBN0)[number % 4]
            items.append(self.noisy_decode("n192_r12", ebn0, rv=number % 4, slot=number % 6,
                                           iter_limit=int(self.rng.integers(2, 4))))
        await self.post(0, items[::2])
        await self.post(1, items[1::2])

    async def readout(self, codes_to_read=None, check=True):
        await super().readout(check=False)
        await self.set_ctrl(read_clear=False)
        await super().readout()


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HistResetTest(HistBaseTest):
    """Window reads in the first accepted cycle after reset and during the reset pass, from the random start
    state and again after counting, at the first and last words."""

    first_last = [hist.address(0, 0), hist.address(0, 1), hist.address(15, 30), hist.address(15, 31)]

    async def configure(self):
        # the reset of env.start() has just ended, so this read is offered in the first cycle after it
        await self.reset_pass_reads()
        await super().configure()
        await self.program(15, codes.load("n192_r12"))
        self.code_index["n192_r12"] = 0
        self.extra_codes = (15,)

    async def reset_pass_reads(self):
        axil = self.env.axil
        tasks = [cocotb.start_soon(axil.read(register, 4)) for register in self.first_last]
        tasks.append(cocotb.start_soon(axil.read(job.STATUS, 4)))
        for register in self.first_last[::-1]:
            tasks.append(cocotb.start_soon(axil.read(register, 4)))
        for _ in range(4):
            tasks.append(cocotb.start_soon(axil.read(hist.address(int(self.rng.integers(16)),
                                                                  int(self.rng.integers(32))), 4)))
        results = [int.from_bytes((await task).data, "little") for task in tasks]
        status = results[len(self.first_last)]
        assert status == hist.STATUS_RESET, f"STATUS reads {status:#x} in the reset pass, expected {hist.STATUS_RESET:#x}"
        await self.wait_hist_idle()
        status = await self.read(job.STATUS)
        assert status == hist.STATUS_IDLE, f"STATUS reads {status:#x} after the reset pass, expected {hist.STATUS_IDLE:#x}"
        for register in self.first_last:
            await self.read(register)

    async def scenario(self):
        await self.set_ctrl()
        code = codes.load("n192_r12")
        offset = self.env.model.cnp_offset
        clean = [self.decode_descriptor(code, exact_llrs(code, 0, 1, True, offset, self.rng), slot=number,
                                        iter_limit=1) for number in range(2)]
        failing = []
        for number in range(2):
            desc, canary = self.decode_descriptor(code, exact_llrs(code, 1, 2, False, offset, self.rng),
                                                  rv=1, slot=8 + number, iter_limit=2)
            desc.code = 15
            failing.append((desc, canary))
        await self.post(0, clean)
        await self.post(1, failing)

    async def readout(self, codes_to_read=None, check=True):
        await super().readout([0, 15])

        # the counters hold events now; after a second reset they read 0 again from the first access
        env = self.env
        dut = env.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await RisingEdge(dut.clk)
        first = cocotb.start_soon(env.axil.read(hist.address(0, 1), 4))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        seen = int.from_bytes((await first).data, "little")
        assert seen == 0, f"HIST[0][1] reads {seen} in the first access after reset"
        env.software = type(env.software)()
        env.model.harq = type(env.model.harq)()
        await self.reset_pass_reads()
        await ClockCycles(dut.clk, 4)
        self.check_epoch(records=[])


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HistBackToBackTest(HistBaseTest):
    """Decodes of one code held behind a disabled completion ring and released together, with the code's bins
    read back to back, first plain and then with READ_CLEAR."""

    # bins 1 and 2 fill one counter each, and bins 2 and 3 share a RAM word
    outcomes = [(1, True), (1, True), (2, True), (3, True), (2, True), (2, True), (3, True)]

    async def scenario(self):
        await self.set_ctrl()
        await self.held_batch(0, 0)
        await self.set_ctrl(read_clear=True)
        await self.held_batch(1, 8)
        await self.set_ctrl()

    async def held_batch(self, ring, first_slot):
        code = codes.load("n192_r12")
        offset = self.env.model.cnp_offset
        items = []
        for number, (iterations, ok) in enumerate(self.outcomes):
            data = exact_llrs(code, number % 4, iterations, ok, offset, self.rng)
            items.append(self.decode_descriptor(code, data, rv=number % 4, slot=first_slot + number,
                                                iter_limit=iterations))
        await self.hold_records()
        await self.post(ring, items)
        done = await self.wait_quiet_outputs(len(items))
        self.logger.info(f"{done} of {len(items)} outputs written with the completion ring disabled")
        watched = [hist.address(0, bin_number) for bin_number in (1, 2, 3)]
        self.start_reader(watched)
        self.start_reader(watched)
        await ClockCycles(self.clk, 20)
        await self.write(job.CPL_CTRL, 1)
        await self.wait_for_completions()
        await ClockCycles(self.clk, 40)
        await self.stop_readers()


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HistEventQueueTest(HistBaseTest):
    """A backlog of held records released while a clear of every code runs, so that events queue up."""

    backlog = 8

    async def scenario(self):
        await self.set_ctrl()
        code = codes.load("n192_r12")
        offset = self.env.model.cnp_offset

        def clean(slot):
            data = exact_llrs(code, slot % 4, 1, True, offset, self.rng)
            return self.decode_descriptor(code, data, rv=slot % 4, slot=slot, iter_limit=1)

        await self.post(0, [clean(20), clean(21)])
        await self.wait_for_completions()

        await self.hold_records()
        await self.post(0, [clean(slot) for slot in range(self.backlog)])
        done = await self.wait_quiet_outputs(self.backlog)
        self.logger.info(f"{done} of {self.backlog} outputs written with the completion ring disabled")
        self.start_reader([job.STATUS, hist.address(0, 1)])
        await self.write(hist.HIST_CLEAR, 0xFFFF)
        await self.write(job.CPL_CTRL, 1)
        await self.wait_for_completions()
        await self.stop_readers()

    def count_cover(self, epoch, line):
        super().count_cover(epoch, line)
        enables = [write.accepted for write in epoch.writes if write.register == job.CPL_CTRL and write.data & 1]
        for clear in line.clears:
            release = next((cycle for cycle in enables if cycle > clear.accepted), None)
            if release is None:
                continue
            end = clear.acts_first + self.pass_cycles(clear)
            started = [timed for timed in self.events if release < timed.aw_first < end]
            if len(started) >= 4:
                self.env.cover.hit("hist_backlog_during_clear")


@pyuvm.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
class HistReadErrorTest(HistBaseTest):
    """A NEW whose LLR fetch gets SLVERR, then a COMBINE on its slot, which counts as a first transmission."""

    async def scenario(self):
        code = codes.load("n192_r12")
        words = {}

        def clean(slot, combine, rv=0):
            if slot not in words:
                words[slot] = frame(code, 0, code.buf_len, CLEAN_EBN0, self.rng)[1]
            data = llr_bytes(noise_free_llrs(sent_bits(code, rv, code.buf_len, words[slot])), self.rng)
            return self.decode_descriptor(code, data, rv=rv, slot=slot, combine=combine, iter_limit=1)

        for ring, filter_mode, base in ((0, hist.FILTER_COMBINED, 2), (1, hist.FILTER_FIRST, 10)):
            await self.set_ctrl(True, filter_mode)
            failed_new = clean(base + 1, 0)
            self.read_error(failed_new[0])
            await self.post(ring, [clean(base, 0), clean(base, 1, rv=2), failed_new, clean(base + 1, 1, rv=2)])
            await self.wait_for_completions()
            await self.read(hist.address(0, 1))


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class HistRegisterTest(HistBaseTest):
    """ID, STATUS after reset, HIST_CTRL read back, HIST_CLEAR strobes, writes to the window and bin 0."""

    async def configure(self):
        seen = await self.read(job.ID)
        assert seen == hist.ID_VALUE, f"ID reads {seen:#010x}, expected {hist.ID_VALUE:#010x}"
        seen = await self.read(job.STATUS)
        assert seen == hist.STATUS_RESET, f"STATUS reads {seen:#x} right after reset, expected {hist.STATUS_RESET:#x}"
        for register in (hist.HIST_CTRL, hist.HIST_CLEAR, hist.address(3, 7)):
            await self.read(register)
        await self.wait_hist_idle()
        seen = await self.read(job.STATUS)
        assert seen == hist.STATUS_IDLE, f"STATUS reads {seen:#x} after the reset pass, expected {hist.STATUS_IDLE:#x}"

        for data, strobe in ((0xFFFF_FFFF, 0xF), (0x0, 0x2), (0x0, 0xE), (0x5, 0x1), (0xFFFF_FF03, 0x1), (0x0, 0xF)):
            await self.write(hist.HIST_CTRL, data, strobe)
            await self.read(hist.HIST_CTRL)
        await super().configure()
        await self.program(15, codes.load("n192_r12"))
        self.code_index["n192_r12"] = 0
        self.extra_codes = (15,)

    async def scenario(self):
        await self.set_ctrl()
        code = codes.load("n192_r12")
        offset = self.env.model.cnp_offset
        items = [self.decode_descriptor(code, exact_llrs(code, 0, 1, True, offset, self.rng), slot=number,
                                        iter_limit=1) for number in range(3)]
        items.append(self.decode_descriptor(code, exact_llrs(code, 1, 2, False, offset, self.rng), rv=1, slot=3,
                                            iter_limit=2))
        upper = self.decode_descriptor(code, exact_llrs(code, 2, 1, True, offset, self.rng), rv=2, slot=4,
                                       iter_limit=1)
        upper[0].code = 15
        items.append(upper)
        await self.post(0, items)
        await self.wait_for_completions()
        await self.wait_hist_idle()
        await ClockCycles(self.clk, 2 * hist.EVENT_COUNT_CYCLES)

        # writes to the window are ignored
        for register, data in ((hist.address(0, 1), 0x1234), (hist.address(0, 0), 0xFFFF_FFFF),
                               (hist.address(0, 31), 0), (hist.address(15, 1), 0x8000_0000)):
            await self.write(register, data)
            await self.read(register)
        for register in (hist.address(0, 1), hist.address(0, 31), hist.address(15, 1)):
            await self.read(register)
        self.env.cover.hit("hist_window_write_ignored")

        # bin 0 with READ_CLEAR, then the strobes of HIST_CLEAR
        await self.set_ctrl(read_clear=True)
        await self.read(hist.address(0, 0))
        await self.read(hist.address(0, 1))
        await self.read(hist.address(0, 1))
        await self.set_ctrl()
        await self.write(hist.HIST_CLEAR, 0xFFFF, strobe=0xC)
        await self.read(hist.address(0, 31))
        await self.read(hist.address(15, 1))
        await self.write(hist.HIST_CLEAR, 0x8000, strobe=0x2)
        await self.read(hist.address(0, 31))
        await self.read(hist.address(15, 1))
        await self.wait_hist_idle()

    def count_cover(self, epoch, line):
        super().count_cover(epoch, line)
        for read in line.reads:
            if read.place is not None and read.place[1] == 0 and read.read_clear:
                self.env.cover.hit("hist_bin0_read_clear")
