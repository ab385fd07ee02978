"""Decode-outcome histograms: the counters, and the range a read may return when it races events."""

import math
from dataclasses import dataclass, field

from . import job

HIST_CTRL = 0x030
HIST_CLEAR = 0x034
HIST_BASE = 0x800
HIST_END = 0x1000
CODE_STRIDE = 128

ID_VALUE = job.ID_VALUE
STATUS_RESET = 0x3
STATUS_IDLE = 0x1
STATUS_HIST_BUSY = 0x2

CODES = 16
BINS = 32
FAIL_BIN = 31
COUNTER_MAX = 2**32 - 1
WORDS_PER_CODE = BINS // 2

ENABLE = 0x1
FILTER_SHIFT = 1
READ_CLEAR = 0x8
CTRL_MASK = 0xF

FILTER_ALL = 0
FILTER_FIRST = 1
FILTER_COMBINED = 2
FILTER_ALL_TOO = 3

FIRST = "first"
COMBINED = "combined"

# timing bounds, in cycles
READ_ANSWER_CYCLES = 16
EVENT_COUNT_CYCLES = 16
RESET_CLEAR_CYCLES = CODES * WORDS_PER_CODE


def address(code, bin_number):
    return HIST_BASE + CODE_STRIDE * code + 4 * bin_number


def window(register):
    """(code, bin) of a window address, or None outside the window."""
    if not HIST_BASE <= register < HIST_END:
        return None
    offset = (register - HIST_BASE) & ~3
    return offset // CODE_STRIDE, (offset % CODE_STRIDE) // 4


def ctrl_value(enable=True, filter_mode=FILTER_ALL, read_clear=False):
    return (ENABLE if enable else 0) | filter_mode << FILTER_SHIFT | (READ_CLEAR if read_clear else 0)


def accepts(ctrl, kind):
    if not ctrl & ENABLE:
        return False
    mode = ctrl >> FILTER_SHIFT & 3
    if mode == FILTER_FIRST:
        return kind == FIRST
    if mode == FILTER_COMBINED:
        return kind == COMBINED
    return True


def load_kind(harq, desc):
    """Kind of a decode job's event: COMBINED when its load will add onto a valid slot, else FIRST."""
    if desc.op == job.COSTS:
        return FIRST
    return COMBINED if desc.combine and harq.valid[desc.slot] else FIRST


def clear_mask(data, strobe):
    """Codes that a HIST_CLEAR write clears: the bits of byte 0 and byte 1 that were written."""
    mask = 0
    for lane in range(2):
        if strobe >> lane & 1:
            mask |= data & 0xFF << (8 * lane)
    return mask


def merge(old, data, strobe, mask):
    return job.Registers.merge(old, data, strobe, mask)


@dataclass(frozen=True)
class Event:
    code: int
    bin: int
    kind: str


def event_of(desc, record, kind):
    """The event a completion record adds, or None for a record that is not counted."""
    if desc.op not in (job.DECODE, job.COSTS):
        return None

    # a symbol-cost decode adds onto no slot, whatever kind the caller passed
    if desc.op == job.COSTS:
        kind = FIRST
    if record.status == job.OK and 1 <= record.iterations <= job.MAX_ITER:
        return Event(desc.code, record.iterations, kind)
    if record.status == job.DECODE_FAIL:
        return Event(desc.code, FAIL_BIN, kind)
    return None


class Histogram:
    """The counters and HIST_CTRL as a sequence of register accesses and events sees them."""

    def __init__(self):
        self.counters = [[0] * BINS for _ in range(CODES)]
        self.ctrl = 0

    def count(self, event):
        if event is None or not accepts(self.ctrl, event.kind):
            return False
        row = self.counters[event.code]
        row[event.bin] = min(row[event.bin] + 1, COUNTER_MAX)
        return True

    def clear(self, mask):
        for code in range(CODES):
            if mask >> code & 1:
                self.counters[code] = [0] * BINS

    def read(self, register):
        place = window(register)
        if place is not None:
            code, bin_number = place
            if bin_number == 0:
                return 0
            value = self.counters[code][bin_number]
            if self.ctrl & READ_CLEAR:
                self.counters[code][bin_number] = 0
            return value
        if register == HIST_CTRL:
            return self.ctrl
        return 0

    def write(self, register, data, strobe=0xF):
        if register == HIST_CTRL:
            self.ctrl = merge(self.ctrl, data, strobe, CTRL_MASK)
        elif register == HIST_CLEAR:
            self.clear(clear_mask(data, strobe))


@dataclass
class TimedEvent:
    """An event whose record was started somewhere in [earliest, latest] and counted by deadline."""

    event: Event
    earliest: int
    latest: int
    deadline: float
    label: str = ""


@dataclass
class WindowRead:
    register: int
    accepted: int
    reached_by: int
    value: int
    read_clear: bool = False

    @property
    def place(self):
        return window(self.register)


@dataclass
class TimedWrite:
    """A register write: both AW and W accepted by cycle accepted, acting in [acts_first, acts_last]."""

    register: int
    data: int
    strobe: int
    accepted: int
    acts_first: int
    acts_last: int
    value: int = 0


@dataclass
class BusyPeriod:
    """A clear pass that starts in [start_first, start_last] and is known to have ended by end."""

    start_first: int
    start_last: int
    end: float = math.inf


@dataclass
class Bounds:
    certain: int = 0
    possible: int = 0
    certain_labels: list = field(default_factory=list)
    possible_labels: list = field(default_factory=list)


class Timeline:
    """Checks window reads against events whose timing is known only within bounds.

    A read accepted at cycle a reaches the counters no earlier than a and no later than its
    reached_by cycle. An event is certainly in a read when it was counted before a, and possibly
    when its record may have been started before the read reached the counters. With
    READ_CLEAR, every event lands in exactly one read, so the values of a counter since its
    last HIST_CLEAR add up: for each read, the sum of the earlier clearing reads plus its own
    value must lie between the events certainly and possibly counted before it.
    """

    def __init__(self, reset_cycle=0):
        self.reset_cycle = reset_cycle
        self.events = []
        self.reads = []
        self.ctrl_writes = []
        self.clears = []
        self.busy = [BusyPeriod(reset_cycle, reset_cycle)]

    def add_event(self, timed):
        if timed.event is not None:
            self.events.append(timed)

    def add_read(self, read):
        read.read_clear = bool(self.ctrl_before(read.accepted) & READ_CLEAR)
        self.reads.append(read)

    def add_ctrl(self, write):
        previous = self.ctrl_writes[-1].value if self.ctrl_writes else 0
        write.value = merge(previous, write.data, write.strobe, CTRL_MASK)
        self.ctrl_writes.append(write)

    def add_clear(self, write):
        write.value = clear_mask(write.data, write.strobe)
        if write.value:
            self.clears.append(write)
            self.busy.append(BusyPeriod(write.acts_first, write.acts_last))

    def busy_ended_by(self, accepted, reached_by):
        """A STATUS read accepted at accepted read HIST_BUSY as 0: every pass started before it had ended."""
        for period in self.busy:
            if period.start_last < accepted and period.end > reached_by:
                period.end = reached_by

    def deadline(self, aw_cycle):
        """Last cycle at which an event whose record AWVALID rose at aw_cycle is counted."""
        end = aw_cycle
        for period in self.busy:
            if period.start_first <= aw_cycle < period.end:
                end = max(end, period.end)
        return end + EVENT_COUNT_CYCLES

    # HIST_CTRL
    def ctrl_before(self, cycle):
        """HIST_CTRL as a read or READ_CLEAR accepted at cycle sees it: writes accepted before cycle."""
        value = 0
        for write in self.ctrl_writes:
            if write.accepted < cycle:
                value = write.value
        return value

    def ctrl_in_force(self, earliest, latest):
        """Every HIST_CTRL value that may be in force at some cycle of [earliest, latest]."""
        values = []
        writes = self.ctrl_writes
        if not writes or writes[0].acts_last > earliest:
            values.append(0)
        for number, write in enumerate(writes):
            following = writes[number + 1] if number + 1 < len(writes) else None
            if write.acts_first <= latest and (following is None or following.acts_last > earliest):
                values.append(write.value)
        return values

    def acceptance(self, timed):
        """(certainly counted, possibly counted) under ENABLE and FILTER."""
        verdicts = [accepts(value, timed.event.kind) for value in self.ctrl_in_force(timed.earliest, timed.latest)]
        return all(verdicts), any(verdicts)

    # HIST_CLEAR
    def last_clear(self, code, read):
        """The last clear of code that acts before the read: AW and W accepted before the AR."""
        found = None
        for write in self.clears:
            if write.value >> code & 1 and write.accepted < read.accepted:
                found = write
        return found

    def bounds(self, code, bin_number, read, after_read=None):
        """Events of one counter certainly and possibly counted before read, since its last clear.

        after_read: an earlier clearing read, so the events must also come after it.
        """
        clear = self.last_clear(code, read)
        result = Bounds()
        for timed in self.events:
            event = timed.event
            if (event.code, event.bin) != (code, bin_number):
                continue
            certain_accept, possible_accept = self.acceptance(timed)
            if not possible_accept:
                continue
            certain = certain_accept and timed.deadline < read.accepted
            possible = timed.earliest < read.reached_by
            if clear is not None:
                certain = certain and timed.earliest >= clear.acts_last
                possible = possible and timed.latest >= clear.acts_first
            if after_read is not None:
                certain = certain and timed.earliest >= after_read.reached_by
                possible = possible and timed.deadline >= after_read.accepted
            if certain:
                result.certain += 1
                result.certain_labels.append(timed.label)
            if possible:
                result.possible += 1
                result.possible_labels.append(timed.label)
        return result

    def check(self):
        """Every window read against its bounds, as a list of problems."""
        problems = []
        reads = sorted(self.reads, key=lambda read: read.accepted)
        for number, read in enumerate(reads):
            place = read.place
            if place is None:
                continue
            code, bin_number = place
            if bin_number == 0:
                if read.value != 0:
                    problems.append(f"read of HIST[{code}][0] at cycle {read.accepted} returned {read.value}")
                continue
            clear = self.last_clear(code, read)
            since = clear.accepted if clear is not None else -1
            earlier = [other for other in reads[:number]
                       if other.place == place and other.read_clear and other.accepted > since]
            before = sum(other.value for other in earlier)

            total = self.bounds(code, bin_number, read)
            if not total.certain <= before + read.value <= total.possible:
                problems.append(self._describe(read, before, total, "since the last clear"))
            if read.read_clear:
                own = self.bounds(code, bin_number, read, earlier[-1] if earlier else None)
                if not own.certain <= read.value <= own.possible:
                    problems.append(self._describe(read, 0, own, "since the previous clearing read"))
        return problems

    @staticmethod
    def _describe(read, before, bounds, span):
        code, bin_number = read.place
        clearing = " with READ_CLEAR" if read.read_clear else ""
        text = (f"read of HIST[{code}][{bin_number}]{clearing} accepted at cycle {read.accepted} "
                f"returned {read.value}")
        if before:
            text += f" after {before} returned by earlier clearing reads"
        text += (f", expected {bounds.certain} to {bounds.possible} events {span} "
                 f"(certain: {', '.join(bounds.certain_labels) or 'none'}; "
                 f"possible: {', '.join(bounds.possible_labels) or 'none'})")
        return text
