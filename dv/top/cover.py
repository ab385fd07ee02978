"""Cover points of the top-level test plan, counted from what the testbench sends and sees."""

import json
import os
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from cover_layer import LAYER_POINTS, SLOT_POINTS, LayerCoverWatch
from klmodel import code as codes
from klmodel import decoder, gf, job, ratematch, tems

REFUSE_POINTS = {reason: f"refuse_{name.lower()}" for reason, name in codes.REASON_NAMES.items() if reason}
STATUS_POINTS = {status: f"status_{name.lower()}" for status, name in job.STATUS_NAMES.items()}
PREEMPT_POINTS = {ring: f"ring{ring}_preempts_lower" for ring in range(job.RINGS - 1)}

# counted by the histogram tests from their port log and the model's events
HIST_POINTS = [
    "hist_codes_3",
    "hist_iteration_bins_3",
    "hist_fail_bin",
    "hist_ctrl_write_event_in_flight",
    "hist_event_filtered_out",
    "hist_combine_as_first_counted",
    "hist_combine_as_first_filtered",
    "hist_clear_event_in_flight",
    "hist_clear_during_clear",
    "hist_clear_byte1",
    "hist_read_after_clear",
    "hist_read_event_race",
    "hist_read_clear_race",
    "hist_read_first_access_after_reset",
    "hist_reset_pass_first_word",
    "hist_reset_pass_last_word",
    "hist_back_to_back_counter",
    "hist_back_to_back_word",
    "hist_backlog_during_clear",
    "hist_window_write_ignored",
    "hist_bin0_read_clear",
]

# counted from what the T-EMS tests send and from the model's view of each matched frame
TEMS_POINTS = [
    "tems_row_above_12",
    "tems_output_from_r",
    "code_offset_in_use",
    "row_weight_22_then_3",
]

# counted from what the symbol-cost tests send and see, and from the model's view of each matched job
COST_POINTS = [
    "cost_frame_ems",
    "cost_frame_weight3",
    "cost_frame_tems",
    "cost_unsent_all_zero",
    "cost_punctured_shortened",
    "cost_repeat_saturates",
    "cost_fetch_over_64k",
    "cost_input_unaligned",
    "cost_refused_unaligned_rv",
    "cost_job_on_held_slot",
    "cost_load_beside_bit_decode",
    "bit_load_beside_cost_decode",
    "cost_fetch_slverr_mid",
    "abort_cost_fetch",
    "abort_cost_decoding",
    "cost_invalidate_in_use",
    "cost_reset_mid_load",
    "cost_round_trip",
    "cost_hist_first_counted",
    "cost_hist_filtered_out",
    "code_aligned_partial",
]

POINTS = [
    "punctured_all_zero_llrs",
    "shortened_bit_exact",
    "row_weight_12_then_3",
    "slot_in_flight_new_then_combine",
    "slot_in_flight_combine_then_combine",
    "llr_fetch_slverr_mid",
    "llr_fetch_decerr_mid",
    "abort_decoding",
    "abort_fetch",
    "abort_slot_wait",
    "abort_unload",
    "combine_saturates_pos",
    "combine_saturates_neg",
    "cpl_ring_full",
    *REFUSE_POINTS.values(),
    *STATUS_POINTS.values(),
    *PREEMPT_POINTS.values(),
    "syndrome_zero_iteration_1",
    "iteration_limit_30",
    *HIST_POINTS,
    *LAYER_POINTS,
    *TEMS_POINTS,
    *SLOT_POINTS,
    *COST_POINTS,
]

COSTS = job.COSTS
SYMBOL_BYTES = 64
LONG_FETCH_BYTES = 1 << 16

ID_DESC = 0
ID_LLR = 1
ID_INFO = 2
ID_CPL = 0
SLVERR = 2
DECERR = 3
BEAT = 16


class Cover:
    def __init__(self, logger):
        self.logger = logger
        self.counts = dict.fromkeys(POINTS, 0)

    def hit(self, name, count=1):
        if name not in self.counts:
            raise KeyError(f"unknown cover point {name}")
        self.counts[name] += count

    def commit_status(self, status):
        reason = status >> 4 & 0xF
        if reason in REFUSE_POINTS:
            self.hit(REFUSE_POINTS[reason])

    def write(self, path=None):
        path = path or os.environ.get("KL_COVER_FILE", "cover.json")
        with open(path, "w") as handle:
            json.dump(self.counts, handle, indent=1)
        hit = sum(1 for count in self.counts.values() if count)
        self.logger.info(f"cover points hit: {hit} of {len(self.counts)}, written to {path}")
        for name, count in self.counts.items():
            if count:
                self.logger.info(f"cover {name:40s} {count}")


def decoded_frame_points(code, expected):
    """Points that a matched decode frame hits, from the model's soft LLRs."""
    points = []
    record = expected.record
    if record.status not in (job.OK, job.DECODE_FAIL):
        return points
    if code.shorten:
        points.append("shortened_bit_exact")
    if expected.slot_values is not None:
        soft = ratematch.to_soft(code, expected.slot_values)
        silent = ~np.any(soft, axis=1) & ~code.shortened_mask()
        if silent.any():
            points.append("punctured_all_zero_llrs")
    if record.status == job.OK and record.iterations == 1:
        points.append("syndrome_zero_iteration_1")
    if record.status == job.DECODE_FAIL and record.iterations == job.MAX_ITER:
        points.append("iteration_limit_30")
    if code.offset is not None:
        points.append("code_offset_in_use")
    if is_tems(code):
        if row_weights(code)[1] > 12:
            points.append("tems_row_above_12")
        if expected.slot_values is not None and tems_outputs_from_r(code, ratematch.to_soft(code, expected.slot_values)):
            points.append("tems_output_from_r")
    return points


def cost_frame_points(code, desc, expected, data):
    """Points that a matched symbol-cost job hits, from its input bytes and the model's record."""
    points = []
    record = expected.record
    if record.status == job.BAD_DESC and code is not None and code.k0[desc.rv] % 6:
        points.append("cost_refused_unaligned_rv")
    if record.status not in (job.OK, job.DECODE_FAIL):
        return points

    if is_tems(code):
        points.append("cost_frame_tems")
    elif np.any(np.bincount([entry[1] for entry in code.entries], minlength=code.nb)[: code.nb - code.mb] == 3):
        points.append("cost_frame_weight3")
    else:
        points.append("cost_frame_ems")
    if code.punct and code.shorten:
        points.append("cost_punctured_shortened")
    if len(data) >= LONG_FETCH_BYTES:
        points.append("cost_fetch_over_64k")
    if desc.in_addr % BEAT:
        points.append("cost_input_unaligned")

    # the sums before the clamp, so that a repeat which reaches 255 exactly does not count
    received = np.frombuffer(bytes(data), dtype=np.uint8).reshape(-1, SYMBOL_BYTES).astype(np.int64)
    length = code.n - code.punct - code.shorten
    target = ratematch.buffer_symbols(code)[(code.k0[desc.rv] // 6 + np.arange(len(received))) % length]
    sums = np.zeros((code.n, SYMBOL_BYTES), dtype=np.int64)
    np.add.at(sums, target, received)
    if sums.max() > ratematch.COST_LIMIT:
        points.append("cost_repeat_saturates")
    landed = np.zeros(code.n, dtype=bool)
    landed[target] = True
    if np.any(~landed & ~code.shortened_mask()):
        points.append("cost_unsent_all_zero")
    return points


def is_tems(code):
    return code.kind == codes.TEMS


def tems_outputs_from_r(code, soft):
    """Output entries of the first layer of the first iteration that the T-EMS check node priced
    from R. That layer meets only uniform messages, so the offset plays no part."""
    _, _, _, log = decoder.decode(code, soft, 1, job.CNP_OFFSET_RESET, trace=True)
    layer = log[0][0]["layers"][0]
    v_sym, v_cost, _ = layer["v2c"]
    sym = gf.MUL[v_sym, code.layers()[layer["row"]]["coef"][:, None]]
    z, beta, table = tems.deviations(sym, v_cost)
    min_cost, min_edge = tems.minima(table)
    column = tems.extra_column(min_cost, min_edge)

    # R priced an output where taking R out of the column raises its cost
    costs = tems.edge_costs(min_cost, min_edge, column, sym.shape[-2])
    without = dict(column, r_cost=np.full_like(column["r_cost"], tems.ABSENT))
    from_r = costs < tems.edge_costs(min_cost, min_edge, without, sym.shape[-2])

    out_sym, _ = tems.select(z, beta, costs)
    eta = out_sym ^ (beta[..., None] ^ z)[..., None]
    return int(np.take_along_axis(from_r, eta, axis=-1).sum())


def combine_points(before, staging):
    """Saturation points of a COMBINE onto a valid slot, before the clamp."""
    total = before[: len(staging)] + staging
    points = []
    if total.max() > ratematch.LLR_LIMIT:
        points.append("combine_saturates_pos")
    if total.min() < -ratematch.LLR_LIMIT:
        points.append("combine_saturates_neg")
    return points


def row_weights(code):
    weights = np.count_nonzero(code.H(), axis=1)
    return int(weights.min()), int(weights.max())


@dataclass
class JobTrace:
    ring: int
    index: int
    desc: job.Descriptor
    code: object
    posted: int = None
    flushed: bool = False
    desc_read: int = None
    fetch_start: int = None
    fetch_bursts: int = 0
    fetch_ok_beats: int = 0
    last_byte_seen: bool = False
    output_start: int = None
    done: int = None
    fetch_errors: set = field(default_factory=set)

    @property
    def holds_slot(self):
        desc = self.desc
        return (desc.op == job.DECODE and self.code is not None and desc.iter_limit <= job.MAX_ITER
                and 1 <= desc.e_bits <= ratematch.MAX_E and not self.flushed)

    @property
    def fetch_done(self):
        return self.last_byte_seen and self.fetch_bursts == 0

    def input_range(self):
        if self.code is None:
            return 0, 0
        length = self.desc.e_bits if self.desc.op == job.DECODE else job.info_bytes(self.code)
        if self.desc.op == COSTS:
            length = SYMBOL_BYTES * self.desc.e_bits
        return self.desc.in_addr, self.desc.in_addr + length

    def output_range(self):
        if self.code is None:
            return 0, 0
        if self.desc.op in (job.DECODE, COSTS):
            length = job.info_bytes(self.code)
        else:
            length = ratematch.packed_length(self.desc.e_bits)
        return self.desc.out_addr, self.desc.out_addr + length


def _overlap(low, high, start, end):
    return start < high and low < end


class CoverMonitor:
    """Follows each posted descriptor through the AXI ports and the register writes of the testbench."""

    def __init__(self, env):
        self.env = env
        self.cover = env.cover
        self.reset()
        self.layer_watch = LayerCoverWatch(env.dut, env.cover, env.logger)

    def reset(self):
        self.pending = {ring: deque() for ring in range(job.RINGS)}
        self.enabled = [False] * job.RINGS
        self.active = []
        self.read_order = []
        self.bursts = {arid: deque() for arid in range(16)}
        self.record_addresses = deque()
        self.last_fetch_code = None
        self.cpl_size = 2
        self.cpl_written = 0
        self.cpl_freed = 0
        self.cpl_tail = 0
        self.cpl_full = False

    def attach(self, checker):
        checker.ar_hooks.append(self.on_ar)
        checker.aw_hooks.append(self.on_aw)
        checker.r_beat_hooks.append(self.on_r_beat)
        checker.write_done_hooks.append(self.on_b)
        checker.reset_hooks.append(self.reset)

    @property
    def now(self):
        return self.env.cycles.now

    # testbench side
    def stage(self, ring, index, desc):
        table = self.env.model.table
        code = table.codes[desc.code] if table.valid[desc.code] else None
        self.pending[ring].append(JobTrace(ring, index, desc, code))

    def register_write(self, address, data, strobe):
        now = self.now
        ring, offset = divmod(address - job.RING_BASE_LO, job.RING_STRIDE)
        if 0 <= ring < job.RINGS and address >= job.RING_BASE_LO:
            if offset == job.RING_HEAD - job.RING_BASE_LO:
                for trace in self.pending[ring]:
                    if trace.posted is None:
                        trace.posted = now
            elif offset == job.RING_CTRL - job.RING_BASE_LO and strobe & 1:
                self.enabled[ring] = bool(data & 1)
            elif offset == job.RING_SIZE - job.RING_BASE_LO and strobe & 1 and not self.enabled[ring]:
                self.pending[ring].clear()
        elif address == job.ABORT and strobe & 3 == 3:
            self.abort(data & 0xFFFF)
        elif address == job.FLUSH and strobe & 1:
            for ring in range(job.RINGS):
                if data >> ring & 1:
                    for trace in self.pending[ring]:
                        trace.flushed = trace.flushed or trace.posted is not None
        elif address == job.CPL_SIZE and strobe & 1:
            self.cpl_size = 1 << (data & 0xF)
            self.cpl_written = self.cpl_freed = self.cpl_tail = 0
            self.cpl_full = False
        elif address == job.CPL_TAIL:
            tail = data & 0x7FFF
            self.cpl_freed += (tail - self.cpl_tail) % self.cpl_size
            self.cpl_tail = tail
            self.cpl_full = False

    def abort(self, tag):
        for trace in self.active:
            if trace.desc.tag != tag or trace.done is not None or not trace.holds_slot:
                continue
            if trace.output_start is not None:
                self.cover.hit("abort_unload")
            elif trace.fetch_start is not None and trace.fetch_done:
                self.cover.hit("abort_decoding")
            elif trace.fetch_start is not None:
                self.cover.hit("abort_fetch")
            elif self.slot_holder(trace) is not None:
                self.cover.hit("abort_slot_wait")
        for trace in self.active:
            if trace.desc.tag != tag or trace.done is not None or trace.desc.op != COSTS or trace.code is None:
                continue
            if trace.fetch_start is not None and not trace.fetch_done:
                self.cover.hit("abort_cost_fetch")
            elif trace.fetch_done and trace.output_start is None:
                self.cover.hit("abort_cost_decoding")

    def slot_holder(self, trace):
        """The latest job read before this one that still holds or waits for the same slot."""
        holders = [other for other in self.active
                   if other is not trace and other.done is None and other.holds_slot
                   and other.desc.slot == trace.desc.slot and other.desc_read <= trace.desc_read]
        return max(holders, key=lambda other: other.desc_read, default=None)

    # AXI side
    def on_ar(self, arid, address, beats, cycle):
        start = address & ~(BEAT - 1)
        end = start + BEAT * beats
        if arid == ID_DESC:
            self.descriptor_read(start, end, cycle)
            self.bursts[arid].append(None)
            return
        trace = next((item for item in self.active if item.done is None
                      and _overlap(*item.input_range(), start, end)), None)
        self.bursts[arid].append(trace)
        if trace is None:
            return
        trace.fetch_bursts += 1
        if trace.fetch_start is None:
            trace.fetch_start = cycle
            self.beside_other_kind(trace)
            if arid == ID_LLR:
                previous, self.last_fetch_code = self.last_fetch_code, trace.code
                if previous is not None and row_weights(trace.code)[0] == 3:
                    if row_weights(previous)[1] == 12:
                        self.cover.hit("row_weight_12_then_3")
                    if row_weights(previous)[1] == 22:
                        self.cover.hit("row_weight_22_then_3")

    def beside_other_kind(self, trace):
        """A load of one input kind that starts while a job of the other kind has its input in and
        its output not yet started, so is in or waiting for a decoder slot."""
        kinds = {job.DECODE: COSTS, COSTS: job.DECODE}
        other = kinds.get(trace.desc.op)
        if other is None:
            return
        if any(item is not trace and item.desc.op == other and item.done is None and item.fetch_done
               and item.output_start is None for item in self.active):
            self.cover.hit("cost_load_beside_bit_decode" if trace.desc.op == COSTS else "bit_load_beside_cost_decode")

    def descriptor_read(self, start, end, cycle):
        rings = self.env.software.rings
        for ring, state in rings.items():
            first = max(0, -(-(start - state.base) // job.DESC_BYTES))
            last = min(1 << state.size_log2, -(-(end - state.base) // job.DESC_BYTES))
            for index in range(first, last):
                queue = self.pending[ring]
                position = next((number for number, item in enumerate(queue) if item.index == index), None)
                if position is None:
                    continue
                for _ in range(position):
                    queue.popleft()
                trace = queue.popleft()
                trace.desc_read = cycle
                self.read_order.append((ring, index))
                self.active.append(trace)
                self.descriptor_events(trace, cycle)

    def descriptor_events(self, trace, cycle):
        if trace.flushed:
            return
        posted = trace.posted if trace.posted is not None else cycle
        for lower in range(trace.ring + 1, job.RINGS):
            if self.enabled[lower] and any(other.posted is not None and other.posted < posted and not other.flushed
                                           for other in self.pending[lower]):
                self.cover.hit(PREEMPT_POINTS[trace.ring])
                break
        if trace.desc.op == COSTS and trace.code is not None:
            if any(other.holds_slot and other.done is None and other.desc.slot == trace.desc.slot
                   for other in self.active if other is not trace):
                self.cover.hit("cost_job_on_held_slot")
        if trace.holds_slot and trace.desc.combine:
            holder = self.slot_holder(trace)
            if holder is not None:
                self.cover.hit("slot_in_flight_combine_then_combine" if holder.desc.combine
                               else "slot_in_flight_new_then_combine")

    def on_r_beat(self, rid, address, response, last, cycle):
        queue = self.bursts[rid]
        trace = queue[0] if queue else None
        if last and queue:
            queue.popleft()
        if rid == ID_DESC:
            if response != 0:
                for ring, state in self.env.software.rings.items():
                    if state.base <= address < state.base + (job.DESC_BYTES << state.size_log2):
                        self.enabled[ring] = False
            return
        if trace is None:
            return
        low, high = trace.input_range()
        if last:
            trace.fetch_bursts -= 1
        if not _overlap(low, high, address, address + BEAT):
            return
        holds_last = address <= high - 1 < address + BEAT
        trace.last_byte_seen |= holds_last
        if response == 0:
            trace.fetch_ok_beats += 1
        elif rid == ID_LLR and trace.fetch_ok_beats and not holds_last and response not in trace.fetch_errors:
            trace.fetch_errors.add(response)
            if trace.desc.op == COSTS:
                if response == SLVERR:
                    self.cover.hit("cost_fetch_slverr_mid")
            else:
                self.cover.hit("llr_fetch_slverr_mid" if response == SLVERR else "llr_fetch_decerr_mid")

    def on_aw(self, awid, address, beats, cycle):
        if awid == ID_CPL:
            self.record_addresses.append(address)
            return
        start = address & ~(BEAT - 1)
        end = start + BEAT * beats
        for trace in self.active:
            if trace.done is None and trace.output_start is None and _overlap(*trace.output_range(), start, end):
                trace.output_start = cycle

    def on_b(self, bid, response, cycle):
        if bid != ID_CPL or not self.record_addresses:
            return
        address = self.record_addresses.popleft()
        self.cpl_written += 1
        if not self.cpl_full and self.cpl_written - self.cpl_freed >= self.cpl_size - 1:
            self.cpl_full = True
            self.cover.hit("cpl_ring_full")
        if response != 0:
            return
        record = job.Completion.unpack(self.env.memory.read(address, job.CPL_BYTES))
        for trace in self.active:
            tag = 0 if record.status == job.DESC_ERR else trace.desc.tag
            if trace.done is None and (trace.ring, trace.index, tag) == (record.ring, record.index, record.tag):
                trace.done = cycle
                break
        self.active = [trace for trace in self.active if trace.done is None]
