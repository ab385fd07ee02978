# Testbench of the trellis-EMS check node in kl_cnp, alone and mixed with EMS rows, against klmodel.tems
import os
import random
import re
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

import kl_sim
from klmodel import ems, gf, tems
from test_kl_cnp import (
    LANES,
    LEAD,
    MSG_LEN,
    PAIR_BITS,
    RW_MASK,
    Bench,
    make_message,
    out_start,
    pack_ctl,
    pack_pairs,
    seed,
    unpack_ctl,
    unpack_found,
    unpack_pairs,
)

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_cnp_tems"
SOURCES = ["rtl/kl_cnp.f"]

EMS = 0
TEMS = 1
KIND_NAMES = {EMS: "EMS", TEMS: "T-EMS"}
MIN_DC = 3
MAX_DC = {EMS: 12, TEMS: 24}
COST_MAX = 255
# the slow run takes more and longer rows in every test
LONG = os.environ.get("KL_CNP_TEMS_LONG") == "1"


def read_tems_out_delay():
    text = (REPO / "rtl" / "kl_pkg.sv").read_text()
    found = re.search(r"^\s*tems_out_delay\s*:\s*(\d+)\s*,", text, re.MULTILINE)
    assert found, "tems_out_delay not found in KL_CFG (rtl/kl_pkg.sv)"
    return int(found.group(1))


TEMS_OUT_DELAY = read_tems_out_delay()
# the extra column holds its register set for 68 cycles from the cycle after the last input beat
TEMS_SCAN_CYCLES = 68


def tems_out_start(dc, edge):
    """kl_tems_out_start: edges leave in ascending order after the last input beat and the delay."""
    return MSG_LEN * dc + TEMS_OUT_DELAY + MSG_LEN * edge


def kind_out_start(kind, dc, edge):
    return tems_out_start(dc, edge) if kind == TEMS else out_start(dc, edge)


def tems_spans(dc):
    """Row cycles over which a T-EMS row holds each register set of the engine and the
    output port ("Klatovy-LDPC design", section "T-EMS engine")."""
    return [
        (0, MSG_LEN * dc - 1),
        (2, MSG_LEN * dc + 1),
        (MSG_LEN * dc, MSG_LEN * dc + TEMS_SCAN_CYCLES - 1),
        (MSG_LEN * dc + TEMS_SCAN_CYCLES, 2 * MSG_LEN * dc + TEMS_SCAN_CYCLES - 1),
        (tems_out_start(dc, 0), tems_out_start(dc, dc - 1) + MSG_LEN - 1),
    ]


def tems_follow(dc_before, dc_after):
    """Fewest cycles from one T-EMS row's accept to the next one's, each set being free
    again from the new row's first use of it."""
    return max(
        last - first + 1 for (_, last), (first, _) in zip(tems_spans(dc_before), tems_spans(dc_after))
    )


def tems_period(dc):
    return tems_follow(dc, dc)


# T-EMS inputs: 16 distinct symbols, first cost 0, costs never decrease, all 16 real
def tems_message(rng, kind):
    syms = rng.sample(range(64), MSG_LEN)
    if kind == "flat":
        base = rng.randrange(64)
        return [base ^ eta for eta in range(MSG_LEN)], [0] * MSG_LEN
    if kind == "shortened":
        # the fixed message of a shortened VN after the permutation by h
        scale = rng.randrange(1, 64)
        return [int(gf.mul(symbol, scale)) for symbol in range(MSG_LEN)], [0] + [COST_MAX] * (MSG_LEN - 1)
    if kind == "saturate":
        return syms, sorted([0] + [rng.randrange(200, 256) for _ in range(MSG_LEN - 1)])
    if kind == "top":
        return syms, [0] + sorted(rng.choice([252, 254, 255, 255, 255]) for _ in range(MSG_LEN - 1))
    if kind == "ties":
        return syms, sorted([0] + [rng.randrange(4) for _ in range(MSG_LEN - 1)])
    if kind == "level":
        level = rng.randrange(1, 8)
        return syms, [0] + [level] * (MSG_LEN - 1)
    if kind == "low":
        # few symbols, so deviations of different edges meet on the same eta
        pool = rng.sample(range(64), 20)
        return rng.sample(pool, MSG_LEN), sorted([0] + [rng.randrange(24) for _ in range(MSG_LEN - 1)])
    if kind == "half":
        # pairs of these pass 255 and meet single deviations of about the same cost
        return syms, sorted([0] + [rng.randrange(110, 200) for _ in range(MSG_LEN - 1)])
    if kind == "wide":
        return syms, sorted([0] + [rng.randrange(256) for _ in range(MSG_LEN - 1)])
    return syms, sorted([0] + [rng.randrange(48) for _ in range(MSG_LEN - 1)])


TEMS_KINDS = ("random", "random", "wide", "low", "ties", "level", "half", "saturate", "flat", "shortened")


class TemsRow:
    """One row of either kind. `edge_kinds(lane, edge)` names the message kind of each input."""

    def __init__(self, index, dc, kind, rng, edge_kinds=None, messages=None):
        self.index = index
        self.dc = dc
        self.kind = kind
        self.tag = index % 16
        self.offset = rng.randrange(256)
        self.sym = np.zeros((LANES, dc, MSG_LEN), dtype=np.int64)
        self.cost = np.zeros((LANES, dc, MSG_LEN), dtype=np.int64)
        if messages is not None:
            self.sym[:], self.cost[:] = messages
        elif kind == TEMS:
            for lane in range(LANES):
                for edge in range(dc):
                    name = edge_kinds(lane, edge) if edge_kinds else rng.choice(TEMS_KINDS)
                    self.sym[lane, edge], self.cost[lane, edge] = tems_message(rng, name)
        else:
            for lane in range(LANES):
                name = rng.choice(("random", "saturate", "steep", "zero"))
                for edge in range(dc):
                    self.sym[lane, edge], self.cost[lane, edge] = make_message(rng, name, None)
        if kind == TEMS:
            self.out_sym, self.out_cost, self.out_found = tems.check_node(self.sym, self.cost)
            assert (np.asarray(self.out_found) == MSG_LEN).all(), f"row {index}: the model gives a T-EMS found count below 16"
        else:
            self.out_sym, self.out_cost, self.out_found = ems.check_node(self.sym, self.cost, self.offset)
        self.accept = None
        self.t0 = None
        self.beats_seen = 0
        self.first_out = None
        self.last_out = None

    def describe(self):
        return f"row {self.index} ({KIND_NAMES[self.kind]}, dc {self.dc}, tag {self.tag})"


class TemsBench(Bench):
    def __init__(self, dut, rng, lead=LEAD):
        super().__init__(dut, rng, lead)
        assert self.kind is not None, "kl_cnp has no rsv_kind port"
        self.idle_kind = EMS
        self.out_cycles = []

    def schedule(self, row, cycle):
        row.accept = cycle
        row.t0 = cycle + self.lead
        for edge in range(row.dc):
            for beat in range(MSG_LEN):
                when = row.t0 + MSG_LEN * edge + beat
                assert when not in self.inputs, f"{row.describe()}: accepted with input beat {when} already taken"
                self.inputs[when] = (row, edge, beat)
        for edge in range(row.dc):
            start = row.t0 + kind_out_start(row.kind, row.dc, edge)
            for beat in range(MSG_LEN):
                when = start + beat
                assert when not in self.expected, (
                    f"{row.describe()} accepted at {cycle}: its output beat at {when} meets "
                    f"{self.expected[when][0].describe()} on the output port"
                )
                self.expected[when] = (row, edge, beat)
        row.first_out = row.t0 + min(kind_out_start(row.kind, row.dc, edge) for edge in range(row.dc))
        row.last_out = row.t0 + max(kind_out_start(row.kind, row.dc, edge) for edge in range(row.dc)) + MSG_LEN - 1

    def drive(self, request):
        dut = self.dut
        rng = self.rng
        if request is not None:
            dut.rsv_valid.value = 1
            dut.rsv_dc.value = request.dc
            self.kind.value = request.kind
        else:
            dut.rsv_valid.value = 0
            self.idle_dc = rng.randrange(RW_MASK + 1)
            self.idle_kind = rng.randrange(2)
            dut.rsv_dc.value = self.idle_dc
            self.kind.value = self.idle_kind
        slot = self.inputs.pop(self.cycle, None)
        if slot is None:
            dut.in_ctl.value = pack_ctl(0, rng.randrange(16), rng.randrange(RW_MASK + 1), rng.randrange(RW_MASK + 1), rng.randrange(16))
            dut.in_pair.value = rng.getrandbits(LANES * PAIR_BITS)
            dut.in_offset.value = rng.randrange(256)
            return
        row, edge, beat = slot
        dut.in_ctl.value = pack_ctl(1, beat, edge, row.dc, row.tag)
        dut.in_pair.value = pack_pairs(row.sym[:, edge, beat], row.cost[:, edge, beat])
        # T-EMS takes no offset, so its rows see a random one
        keep = row.kind == EMS and edge == 0 and beat == 0
        dut.in_offset.value = row.offset if keep else rng.randrange(256)

    def check(self):
        dut = self.dut
        valid, beat, edge, dc, tag = unpack_ctl(int(dut.out_ctl.value))
        if valid:
            self.out_cycles.append(self.cycle)
        slot = self.expected.pop(self.cycle, None)
        if slot is None:
            assert not valid, f"cycle {self.cycle}: output beat {beat} of edge {edge} (dc {dc}, tag {tag}) where none is due"
            return
        row, want_edge, want_beat = slot
        assert valid, f"cycle {self.cycle}: {row.describe()} edge {want_edge} beat {want_beat} missing"
        assert (beat, edge, dc, tag) == (want_beat, want_edge, row.dc, row.tag), (
            f"cycle {self.cycle}: {row.describe()} control beat {beat} edge {edge} dc {dc} tag {tag}, "
            f"expected beat {want_beat} edge {want_edge} dc {row.dc} tag {row.tag}"
        )
        syms, costs = unpack_pairs(int(dut.out_pair.value))
        found = unpack_found(int(dut.out_found.value))
        want_syms = row.out_sym[:, want_edge, want_beat].tolist()
        want_costs = row.out_cost[:, want_edge, want_beat].tolist()
        want_found = row.out_found[:, want_edge].tolist()
        if (syms, costs, found) != (want_syms, want_costs, want_found):
            lanes = [lane for lane in range(LANES) if (syms[lane], costs[lane], found[lane]) != (want_syms[lane], want_costs[lane], want_found[lane])]
            lane = lanes[0]
            raise AssertionError(
                f"cycle {self.cycle}: {row.describe()} edge {want_edge} beat {want_beat}, lanes {lanes} differ\n"
                f"  symbols {syms}\n  expected {want_syms}\n  costs {costs}\n  expected {want_costs}\n"
                f"  found {found}\n  expected {want_found}\n"
                f"  lane {lane} inputs (symbol, cost) by edge:\n"
                + "\n".join(
                    f"    edge {index}: {list(zip(row.sym[lane, index].tolist(), row.cost[lane, index].tolist()))}"
                    for index in range(row.dc)
                )
                + f"\n  lane {lane} expected output of edge {want_edge}: "
                f"{list(zip(row.out_sym[lane, want_edge].tolist(), row.out_cost[lane, want_edge].tolist()))}"
            )
        row.beats_seen += 1

    async def run(self, rows, offers, strict=False, budget=None, now=False, stop_at=None):
        """Reserve rows in order, each offered from its cycle in `offers` and held until
        accepted, and check every output until the last row has left. now: the first
        cycle is driven at once, at the falling edge the caller stands on. stop_at: leave
        at that cycle with rows still in flight."""
        self.rows += rows
        queue = list(zip(rows, offers))
        if budget is None:
            budget = max(offers) + sum(16 * row.dc * 3 for row in rows) + 2 * self.lead + 1200
        first = True
        while queue or self.expected or self.inputs:
            if stop_at is not None and self.cycle >= stop_at:
                return [row.accept for row in rows]
            assert self.cycle < budget, f"watchdog: {len(queue)} rows waiting, cycle {self.cycle}"
            if not (first and now):
                await FallingEdge(self.dut.clk)
            first = False
            request = queue[0][0] if queue and self.cycle >= queue[0][1] else None
            self.drive(request)
            await ReadOnly()
            self.check()
            if request is not None:
                if int(self.dut.rsv_ready.value):
                    self.schedule(request, self.cycle)
                    queue.pop(0)
                else:
                    assert not strict, f"cycle {self.cycle}: {request.describe()} refused"
                    self.refused += 1
            elif not MIN_DC <= self.idle_dc <= MAX_DC[self.idle_kind]:
                assert not int(self.dut.rsv_ready.value), (
                    f"cycle {self.cycle}: ready for {KIND_NAMES[self.idle_kind]} weight {self.idle_dc}"
                )
            self.cycle += 1
        for row in rows:
            assert row.beats_seen == row.dc * MSG_LEN, f"{row.describe()}: {row.beats_seen} output beats"
        self.check_order(rows)
        return [row.accept for row in rows]

    def check_order(self, rows):
        ordered = sorted(rows, key=lambda row: row.accept)
        for before, after in zip(ordered, ordered[1:]):
            assert after.first_out > before.last_out, (
                f"{after.describe()} sends from cycle {after.first_out}, before {before.describe()}, "
                f"accepted earlier, ends at {before.last_out}"
            )

    async def restart(self, cycles=3):
        """Reset with the clock running, checking that no output is valid meanwhile, and
        return at the falling edge where rst_n rises, before that cycle is driven."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rsv_valid.value = 0
        dut.in_ctl.value = 0
        dut.rst_n.value = 0
        self.inputs.clear()
        self.expected.clear()
        for _ in range(cycles):
            await ReadOnly()
            assert not unpack_ctl(int(dut.out_ctl.value))[0], f"cycle {self.cycle}: output valid during reset"
            self.cycle += 1
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1


def rows_of(rng, first, kinds_and_weights, **kwargs):
    return [TemsRow(first + index, dc, kind, rng, **kwargs) for index, (kind, dc) in enumerate(kinds_and_weights)]


def lane_pattern(picks):
    """edge_kinds for a row from one choice per lane: picks(lane) gives {edge: kind}, others random."""
    cache = {}

    def edge_kinds(lane, edge):
        if lane not in cache:
            cache[lane] = picks(lane)
        return cache[lane].get(edge, "random")

    return edge_kinds


def sized(short, long):
    return long if LONG else short


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def every_weight(dut):
    """Random T-EMS rows of every weight from 3 to 24, in random order, with mixed
    message kinds in each row. Each row is accepted as soon as the row before it has
    left every register set that it needs."""
    rng = random.Random(seed() + 30)
    bench = TemsBench(dut, rng)
    await bench.reset()
    weights = list(range(MIN_DC, MAX_DC[TEMS] + 1)) * sized(1, 2)
    rng.shuffle(weights)
    rows = rows_of(rng, 0, [(TEMS, dc) for dc in weights])
    offers = []
    when = 0
    for _ in rows:
        when += rng.choice([0, 0, 0, rng.randrange(200)]) if LONG else 0
        offers.append(when)
    accepts = await bench.run(rows, offers)
    for before, after, offer in zip(rows, rows[1:], offers[1:]):
        want = max(offer, before.accept + tems_follow(before.dc, after.dc))
        assert after.accept == want, (
            f"{after.describe()} accepted at {after.accept}, expected {want} "
            f"({before.describe()} accepted at {before.accept}, offer at {offer})"
        )
    dut._log.info("%d T-EMS rows, %d refused cycles, last accepted at %d", len(rows), bench.refused, accepts[-1])


# rows of these weights must come every 16 dc cycles
FULL_PACE_MIN = 12


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def back_to_back(dut):
    """T-EMS rows of one weight reserved as soon as rsv_ready allows, accepted once per
    period. From weight 12 up that is every 16 dc cycles, and both ports then carry one
    pair a cycle across the rows."""
    rng = random.Random(seed() + 31)
    bench = TemsBench(dut, rng)
    await bench.reset()
    periods = {}
    plan = ((3, 3), (4, 3), (5, 3), (6, 3), (12, 3), (24, 2))
    if LONG:
        plan = ((3, 8), (4, 7), (5, 6), (6, 6), (12, 4), (16, 3), (24, 4))
    for dc, count in plan:
        rows = rows_of(rng, len(bench.rows), [(TEMS, dc)] * count)
        accepts = await bench.run(rows, [bench.cycle] * count)
        intervals = [later - earlier for earlier, later in zip(accepts, accepts[1:])]
        periods[dc] = intervals[-1]
        dut._log.info("T-EMS dc %d: accept intervals %s, period %d", dc, intervals, tems_period(dc))
        assert set(intervals) == {tems_period(dc)}, f"dc {dc}: intervals {intervals}, expected {tems_period(dc)}"
        if dc < FULL_PACE_MIN:
            continue
        assert tems_period(dc) == MSG_LEN * dc
        first, last = rows[0].first_out, rows[-1].last_out
        busy = sum(1 for cycle in bench.out_cycles if first <= cycle <= last)
        assert busy == last - first + 1, f"dc {dc}: output port idle in {last - first + 1 - busy} cycles from {first} to {last}"
    dut._log.info("T-EMS row periods: %s", ", ".join(f"dc {dc}: {period}" for dc, period in periods.items()))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def input_set_reuse(dut):
    """For every weight from 3 to 24, a row followed by one whose first input beat comes in
    the cycle after the first row's last beat. The second row is one heavier (weight 5 after
    3 and 4, 24 after 24), so that only the input and table sets hold it back, and two rows
    of weight 3 or 4 would be kept further apart by the extra column. The second row writes
    the engine's input registers right after the extra column has taken the first row's z
    and beta, so an early accept would overwrite them."""
    rng = random.Random(seed() + 38)
    bench = TemsBench(dut, rng)
    await bench.reset()
    for dc in range(MIN_DC, MAX_DC[TEMS] + 1):
        pair = (dc, min(max(dc + 1, 5), MAX_DC[TEMS]))
        assert tems_follow(*pair) == MSG_LEN * dc
        rows = rows_of(rng, len(bench.rows), [(TEMS, weight) for weight in pair])
        accepts = await bench.run(rows, [bench.cycle] * 2)
        assert accepts[1] - accepts[0] == MSG_LEN * dc, (
            f"{rows[1].describe()} accepted {accepts[1] - accepts[0]} cycles after {rows[0].describe()}, "
            f"expected {MSG_LEN * dc}"
        )
    dut._log.info("%d rows, each pair's inputs back to back", len(bench.rows))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def flat_worked_example(dut):
    """The worked example of the T-EMS section: edge 0 flat, edge 1 with deviations 1 at
    2 and 2 at 4, edge 2 with 1 at 3 and 3 at 1, the rest at 10 or more. Edge 0 gets 3
    for eta = 2, and edges 1 and 2 get 0."""
    rng = random.Random(seed() + 32)
    bench = TemsBench(dut, rng)
    await bench.reset()
    sym = np.zeros((LANES, 3, MSG_LEN), dtype=np.int64)
    cost = np.zeros((LANES, 3, MSG_LEN), dtype=np.int64)
    zs = []
    for lane in range(LANES):
        z = [rng.randrange(64) for _ in range(3)]
        zs.append(z)
        sym[lane, 0] = [z[0] ^ eta for eta in range(MSG_LEN)]
        for edge, cheap in ((1, [(1, 2), (2, 4)]), (2, [(3, 1), (1, 3)])):
            rest = rng.sample([eta for eta in range(1, 64) if eta not in dict(cheap)], MSG_LEN - 3)
            rest_costs = sorted(rng.randrange(10, 60) for _ in rest)
            pairs = [(0, 0)] + cheap + list(zip(rest, rest_costs))
            sym[lane, edge] = [z[edge] ^ eta for eta, _ in pairs]
            cost[lane, edge] = [price for _, price in pairs]
    row = TemsRow(0, 3, TEMS, rng, messages=(sym, cost))

    # the example's own figures, as a check on the model too
    for lane, z in enumerate(zs):
        beta = z[0] ^ z[1] ^ z[2]
        out = {edge: dict(zip(row.out_sym[lane, edge].tolist(), row.out_cost[lane, edge].tolist())) for edge in range(3)}
        assert out[0].get(beta ^ z[0] ^ 2) == 3, f"lane {lane}: the model gives edge 0 {out[0].get(beta ^ z[0] ^ 2)} for eta 2"
        for edge in (1, 2):
            assert out[edge].get(beta ^ z[edge] ^ 2) == 0, f"lane {lane}: the model gives edge {edge} a nonzero cost for eta 2"
    await bench.run([row], [0], strict=True)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def one_flat_input(dut):
    """Weight-3 rows with one flat input on a random edge in every lane."""
    rng = random.Random(seed() + 33)
    bench = TemsBench(dut, rng)
    await bench.reset()
    rows = []
    for index in range(sized(4, 12)):
        kinds = lane_pattern(lambda lane: {rng.randrange(3): "flat"})
        rows.append(TemsRow(index, 3, TEMS, rng, edge_kinds=kinds))
    await bench.run(rows, [0] * len(rows))


@cocotb.test(timeout_time=600, timeout_unit="us")
async def shortened_inputs(dut):
    """The shortened VN's fixed message, permuted, on one or more edges, beside flat ones."""
    rng = random.Random(seed() + 34)
    bench = TemsBench(dut, rng)
    await bench.reset()
    rows = []
    for index, dc in enumerate(sized([3, 7], [3, 4, 7, 12, 17, 24])):
        def picks(lane, dc=dc):
            chosen = rng.sample(range(dc), rng.randrange(1, dc))
            return {edge: rng.choice(["shortened", "shortened", "flat"]) for edge in chosen}

        rows.append(TemsRow(index, dc, TEMS, rng, edge_kinds=lane_pattern(picks)))
    await bench.run(rows, [0] * len(rows))


@cocotb.test(timeout_time=600, timeout_unit="us")
async def saturation_and_ties(dut):
    """Costs near 255 and many equal costs, so sums saturate and the minima, the extra
    column and the final sort are decided by their tie rules."""
    rng = random.Random(seed() + 35)
    bench = TemsBench(dut, rng)
    await bench.reset()
    plans = [
        (3, ("half", "top")),
        (3, ("top",)),
        (4, ("ties",)),
        (5, ("level", "half")),
    ]
    if LONG:
        plans += [
            (3, ("saturate", "top")),
            (5, ("top",)),
            (9, ("level",)),
            (6, ("ties", "level", "low")),
            (13, ("saturate", "ties", "half")),
            (20, ("level", "top", "flat")),
        ]
    rows = []
    for index, (dc, kinds) in enumerate(plans):
        rows.append(TemsRow(index, dc, TEMS, rng, edge_kinds=lambda lane, edge, kinds=kinds: rng.choice(kinds)))

    # every edge of a lane with the same message, so each minimum ties across all edges
    for dc, kind in ((3, "ties"), (5, "random"), (4, "shortened")):
        sym = np.zeros((LANES, dc, MSG_LEN), dtype=np.int64)
        cost = np.zeros((LANES, dc, MSG_LEN), dtype=np.int64)
        for lane in range(LANES):
            sym[lane, :], cost[lane, :] = tems_message(rng, kind)
        rows.append(TemsRow(len(rows), dc, TEMS, rng, messages=(sym, cost)))
    await bench.run(rows, [0] * len(rows))
    costs = np.concatenate([row.out_cost.reshape(-1) for row in rows])
    dut._log.info("%d of %d output costs at 255, %d above 200", int((costs == COST_MAX).sum()), costs.size, int((costs > 200).sum()))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def mixed_kinds(dut):
    """EMS and T-EMS rows back to back in both orders: outputs at their times by kind,
    never two rows on the port in one cycle, and rows leave in admission order."""
    rng = random.Random(seed() + 36)
    bench = TemsBench(dut, rng)
    await bench.reset()
    plan = [(TEMS, 12), (EMS, 3), (TEMS, 3), (EMS, 12), (TEMS, 5), (EMS, 4), (EMS, 7), (TEMS, 4)]
    if LONG:
        plan += [(TEMS, 24), (EMS, 12), (TEMS, 17), (TEMS, 4), (EMS, 3), (TEMS, 3)]
    rows = rows_of(rng, 0, plan)
    await bench.run(rows, [bench.cycle] * len(rows))
    if LONG:
        kinds = [rng.choice((EMS, TEMS)) for _ in range(16)]
        weights = [rng.randrange(MIN_DC, MAX_DC[kind] + 1) for kind in kinds]
        rows = rows_of(rng, len(bench.rows), list(zip(kinds, weights)))
        offers = []
        when = bench.cycle
        for _ in rows:
            when += rng.choice([0, 0, 1, rng.randrange(300)])
            offers.append(when)
        await bench.run(rows, offers)
    dut._log.info("%d rows, %d refused cycles", len(bench.rows), bench.refused)


def out_span(kind, dc):
    """First and last output cycle of a row, from its first input beat."""
    starts = [kind_out_start(kind, dc, edge) for edge in range(dc)]
    return min(starts), max(starts) + MSG_LEN - 1


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def kind_switch(dut):
    """Two rows of different kinds offered together on an idle CNP. The second is
    accepted as soon as its input follows the first row's input and its first output
    follows the first row's last output, and not later."""
    rng = random.Random(seed() + 37)
    bench = TemsBench(dut, rng)
    await bench.reset()
    pairs = [((TEMS, 12), (EMS, 4)), ((EMS, 12), (TEMS, 3)), ((TEMS, 3), (EMS, 3)), ((EMS, 3), (TEMS, 5))]
    if LONG:
        pairs += [((TEMS, 24), (EMS, 3)), ((EMS, 3), (TEMS, 24)), ((TEMS, 5), (EMS, 12)), ((EMS, 7), (TEMS, 9))]
    for first, second in pairs:
        rows = rows_of(rng, len(bench.rows), [first, second])
        offer = bench.cycle + rng.randrange(1, 40)
        accepts = await bench.run(rows, [offer, offer])
        assert accepts[0] == offer, f"{rows[0].describe()} on an idle CNP accepted {accepts[0] - offer} cycles late"
        _, last = out_span(*first)
        earliest, _ = out_span(*second)
        want = max(MSG_LEN * first[1], last + 1 - earliest)
        assert accepts[1] - accepts[0] == want, (
            f"{rows[1].describe()} accepted {accepts[1] - accepts[0]} cycles after {rows[0].describe()}, expected {want}"
        )


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset while T-EMS and EMS rows are in flight, then a row offered from the first
    cycle after reset, and traffic again. Nothing from before the reset may come out."""
    rng = random.Random(seed() + 39)
    bench = TemsBench(dut, rng)
    await bench.reset()
    cuts = sized([(400, TEMS)], [(500, TEMS), (150, EMS), (900, TEMS)])
    for cut, first_kind in cuts:
        rows = rows_of(rng, len(bench.rows), [(TEMS, 17), (EMS, 5), (TEMS, 9), (TEMS, 24)])
        start = bench.cycle
        await bench.run(rows, [start] * len(rows), stop_at=start + cut)
        await bench.restart()
        first = TemsRow(len(bench.rows), rng.choice([3, 24]) if first_kind == TEMS else 12, first_kind, rng)
        after = rows_of(rng, len(bench.rows) + 1, [(TEMS, 6), (EMS, 3), (TEMS, 22)])
        released = bench.cycle
        accepts = await bench.run([first], [released], now=True)
        dut._log.info("%s offered in the first cycle after reset, accepted %d cycles later", first.describe(), accepts[0] - released)
        await bench.run(after, [bench.cycle] * len(after))


def tied_pair_message(rng, z, cheap):
    """A T-EMS input with the deviations in cheap, {eta: cost}, and the rest at 40 or more."""
    rest = rng.sample([eta for eta in range(1, 64) if eta not in cheap], MSG_LEN - 1 - len(cheap))
    pairs = sorted(cheap.items(), key=lambda item: item[1])
    pairs += zip(rest, sorted(rng.randrange(40, 256) for _ in rest))
    return [z] + [z ^ eta for eta, _ in pairs], [0] + [price for _, price in pairs]


@cocotb.test(timeout_time=300, timeout_unit="us")
async def tied_pair_paths(dut):
    """One edge holds deviations a and b at cost t, two others hold a and b alone at t + d,
    so both ways of pricing the pair {a, b} without reusing an edge cost 2t + d. The tie
    decides which edge the path takes, and the edges off the path then get Q for a ^ b."""
    rng = random.Random(seed() + 40)
    bench = TemsBench(dut, rng)
    await bench.reset()
    rows = []
    for index, dc in enumerate([3, 4, 3, 5]):
        sym = np.zeros((LANES, dc, MSG_LEN), dtype=np.int64)
        cost = np.zeros((LANES, dc, MSG_LEN), dtype=np.int64)
        for lane in range(LANES):
            a, b = rng.sample(range(1, 64), 2)
            low, step = rng.randrange(1, 8), rng.randrange(1, 8)
            both, only_a, only_b = rng.sample(range(dc), 3)
            for edge in range(dc):
                cheap = {}
                if edge == both:
                    cheap = {a: low, b: low}
                elif edge == only_a:
                    cheap = {a: low + step}
                elif edge == only_b:
                    cheap = {b: low + step}
                sym[lane, edge], cost[lane, edge] = tied_pair_message(rng, rng.randrange(64), cheap)
        rows.append(TemsRow(index, dc, TEMS, rng, messages=(sym, cost)))
    await bench.run(rows, [0] * len(rows))


TESTS = [
    "every_weight",
    "back_to_back",
    "input_set_reuse",
    "flat_worked_example",
    "one_flat_input",
    "shortened_inputs",
    "saturation_and_ties",
    "mixed_kinds",
    "kind_switch",
    "reset_in_traffic",
    "tied_pair_paths",
]


def run(name, sim=None, lead=None, long=False):
    extra_env = {} if lead is None else {"KL_CNP_LEAD": lead}
    if long:
        extra_env["KL_CNP_TEMS_LONG"] = 1
    kl_sim.run_cocotb(
        toplevel="kl_cnp",
        sources=SOURCES,
        test_module="test_kl_cnp_tems",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=11,
        parameters={} if lead is None else {"Lead": lead},
        testcase=TESTS,
        sim=sim,
        timeout_s=3600,
        extra_env=extra_env,
    )


@pytest.mark.unit
def test_kl_cnp_tems():
    run("default")


@pytest.mark.unit
def test_kl_cnp_tems_verilator():
    run("verilator", sim="verilator", long=True)


@pytest.mark.unit
@pytest.mark.slow
def test_kl_cnp_tems_long():
    run("long", long=True)


@pytest.mark.unit
@pytest.mark.slow
def test_kl_cnp_tems_lead33():
    """The lead time that the layer scheduler uses."""
    run("lead33", lead=33)
