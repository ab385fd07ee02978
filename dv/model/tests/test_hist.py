"""Histogram model: bins, kinds, ENABLE and FILTER, saturation, clears and the race bounds."""

import math

import pytest

from klmodel import hist, job
from klmodel.harq import Harq
from klmodel.hist import COMBINED, FIRST, Event, Histogram, TimedEvent, TimedWrite, Timeline, WindowRead
from klmodel.job import Completion, Descriptor


def record(status, iterations=0):
    return Completion(tag=1, ring=0, status=status, index=0, combined=1, iterations=iterations, weight=0)


def test_addresses():
    assert hist.address(0, 0) == 0x800
    assert hist.address(15, 31) == 0xFFC
    assert hist.window(0x800 + 128 * 3 + 4 * 17) == (3, 17)
    assert hist.window(0x7FC) is None
    assert hist.window(hist.HIST_CTRL) is None


def test_bins_of_records():
    desc = Descriptor(code=5, op=job.DECODE)
    assert hist.event_of(desc, record(job.OK, 1), FIRST) == Event(5, 1, FIRST)
    assert hist.event_of(desc, record(job.OK, 30), COMBINED) == Event(5, 30, COMBINED)
    assert hist.event_of(desc, record(job.DECODE_FAIL, 7), FIRST) == Event(5, hist.FAIL_BIN, FIRST)
    for status in (job.BAD_DESC, job.BAD_CODE, job.DESC_ERR, job.READ_ERR, job.WRITE_ERR, job.ABORTED, job.FLUSHED):
        assert hist.event_of(desc, record(status, 3), FIRST) is None
    assert hist.event_of(Descriptor(code=5, op=job.ENCODE), record(job.OK, 0), FIRST) is None


def test_kind_follows_the_slot_not_the_descriptor():
    harq = Harq()
    new = Descriptor(slot=4, combine=0)
    combine = Descriptor(slot=4, combine=1)
    assert hist.load_kind(harq, combine) == FIRST
    harq.store(4, [1, 2, 3], combine=False)
    assert hist.load_kind(harq, combine) == COMBINED
    assert hist.load_kind(harq, new) == FIRST
    harq.release(4, combine=False)
    assert hist.load_kind(harq, combine) == FIRST


def test_kind_after_a_failed_new_in_the_job_model():
    model = job.JobModel()
    model.harq.store(2, [5] * 10, combine=False)
    model.harq.release(2, combine=False)
    assert hist.load_kind(model.harq, Descriptor(slot=2, combine=1)) == FIRST


@pytest.mark.parametrize("filter_mode, first, combined", [
    (hist.FILTER_ALL, True, True),
    (hist.FILTER_FIRST, True, False),
    (hist.FILTER_COMBINED, False, True),
    (hist.FILTER_ALL_TOO, True, True),
])
def test_filter(filter_mode, first, combined):
    ctrl = hist.ctrl_value(True, filter_mode)
    assert hist.accepts(ctrl, FIRST) == first
    assert hist.accepts(ctrl, COMBINED) == combined
    assert not hist.accepts(hist.ctrl_value(False, filter_mode), FIRST)


def test_counting_clearing_and_read_clear():
    model = Histogram()
    model.count(Event(1, 3, FIRST))
    assert model.read(hist.address(1, 3)) == 0
    model.write(hist.HIST_CTRL, hist.ctrl_value())
    for _ in range(3):
        model.count(Event(1, 3, FIRST))
    model.count(Event(9, 31, COMBINED))
    assert model.read(hist.address(1, 3)) == 3
    assert model.read(hist.address(9, 31)) == 1

    model.write(hist.HIST_CLEAR, 1 << 9, strobe=0x1)
    assert model.read(hist.address(9, 31)) == 1
    model.write(hist.HIST_CLEAR, 1 << 9, strobe=0x2)
    assert model.read(hist.address(9, 31)) == 0

    model.write(hist.HIST_CTRL, 0xFFFF_FFF9)
    assert model.read(hist.HIST_CTRL) == 0x9
    assert model.read(hist.address(1, 3)) == 3
    assert model.read(hist.address(1, 3)) == 0
    assert model.read(hist.address(1, 0)) == 0


def test_saturation():
    model = Histogram()
    model.write(hist.HIST_CTRL, hist.ctrl_value())
    model.counters[2][5] = hist.COUNTER_MAX - 1
    for _ in range(3):
        model.count(Event(2, 5, FIRST))
    assert model.read(hist.address(2, 5)) == hist.COUNTER_MAX
    model.write(hist.HIST_CTRL, hist.ctrl_value(read_clear=True))
    assert model.read(hist.address(2, 5)) == hist.COUNTER_MAX
    assert model.read(hist.address(2, 5)) == 0


def write(register, data, accepted, strobe=0xF):
    return TimedWrite(register, data, strobe, accepted, accepted + 1, accepted + 1)


def timed(code, bin_number, latest, earliest=None, kind=FIRST, label=""):
    earliest = latest - 20 if earliest is None else earliest
    return TimedEvent(Event(code, bin_number, kind), earliest, latest, latest + hist.EVENT_COUNT_CYCLES, label)


def read(code, bin_number, accepted, value, reached_by=None):
    reached_by = accepted + hist.READ_ANSWER_CYCLES if reached_by is None else reached_by
    return WindowRead(hist.address(code, bin_number), accepted, reached_by, value)


def timeline_with(events, writes=(), clears=()):
    line = Timeline()
    line.busy[0].end = 0
    for item in writes:
        line.add_ctrl(item)
    for item in clears:
        line.add_clear(item)
    for item in events:
        line.add_event(item)
    return line


def test_timeline_exact_when_nothing_races():
    line = timeline_with([timed(0, 4, 100), timed(0, 4, 200)], [write(hist.HIST_CTRL, 1, 10)])
    line.add_read(read(0, 4, 1000, 2))
    assert not line.check()
    line.add_read(read(0, 4, 1100, 3))
    assert line.check()


def test_timeline_read_racing_an_event():
    line = timeline_with([timed(0, 4, 100, earliest=90)], [write(hist.HIST_CTRL, 1, 10)])
    line.add_read(read(0, 4, 95, 0))
    line.add_read(read(0, 4, 96, 1))
    assert not line.check()
    line.add_read(read(0, 4, 80, 1, reached_by=85))
    assert line.check()


def test_timeline_read_clear_sums():
    events = [timed(0, 7, cycle, earliest=cycle - 5, label=f"e{cycle}") for cycle in (100, 104, 108)]
    line = timeline_with(events, [write(hist.HIST_CTRL, hist.ctrl_value(read_clear=True), 10)])
    line.add_read(read(0, 7, 103, 1))
    line.add_read(read(0, 7, 120, 1))
    line.add_read(read(0, 7, 200, 1))
    assert not line.check()

    line = timeline_with(events, [write(hist.HIST_CTRL, hist.ctrl_value(read_clear=True), 10)])
    line.add_read(read(0, 7, 103, 1))
    line.add_read(read(0, 7, 200, 1))
    assert line.check(), "an event lost between clearing reads must be caught"


def test_timeline_read_clear_uses_value_before_the_write():
    line = timeline_with([timed(0, 2, 50)], [write(hist.HIST_CTRL, 1, 10), write(hist.HIST_CTRL, 9, 300)])
    line.add_read(read(0, 2, 300, 1))
    line.add_read(read(0, 2, 301, 1))
    line.add_read(read(0, 2, 400, 0))
    assert not line.check()
    assert [item.read_clear for item in line.reads] == [False, True, True]


def test_timeline_enable_change_racing_events():
    events = [timed(3, 31, 100, earliest=95), timed(3, 31, 200, earliest=195)]
    line = timeline_with(events, [write(hist.HIST_CTRL, 1, 10), write(hist.HIST_CTRL, 0, 97)])
    line.add_read(read(3, 31, 500, 1))
    assert not line.check()
    line.add_read(read(3, 31, 501, 2))
    assert line.check()


def test_timeline_filter():
    events = [timed(1, 5, 100, kind=FIRST), timed(1, 5, 110, kind=COMBINED), timed(1, 5, 120, kind=COMBINED)]
    line = timeline_with(events, [write(hist.HIST_CTRL, hist.ctrl_value(True, hist.FILTER_COMBINED), 10)])
    line.add_read(read(1, 5, 500, 2))
    assert not line.check()


def test_timeline_clear_racing_events_and_reads():
    events = [timed(2, 9, 100, earliest=100), timed(2, 9, 150, earliest=140), timed(2, 9, 300, earliest=290)]
    clear = write(hist.HIST_CLEAR, 1 << 2, 145)
    line = timeline_with(events, [write(hist.HIST_CTRL, 1, 10)], [clear])
    line.busy_ended_by(410, 420)
    line.add_read(read(2, 9, 145, 2))
    line.add_read(read(2, 9, 146, 0))
    line.add_read(read(2, 9, 600, 2))
    assert not line.check()
    line.add_read(read(2, 9, 601, 3))
    assert line.check()


def test_timeline_deadline_waits_for_a_clear():
    line = Timeline(reset_cycle=0)
    assert line.deadline(100) == math.inf
    line.busy_ended_by(290, 300)
    assert line.deadline(100) == 300 + hist.EVENT_COUNT_CYCLES
    assert line.deadline(400) == 400 + hist.EVENT_COUNT_CYCLES


def test_timeline_bin_zero():
    line = timeline_with([], [write(hist.HIST_CTRL, 1, 10)])
    line.add_read(read(4, 0, 50, 0))
    assert not line.check()
    line.add_read(read(4, 0, 60, 1))
    assert line.check()
