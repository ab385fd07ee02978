# Testbench of kl_vnu, message and decision paths against the model
import os
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import kl_sim
from klmodel import ems
from unit.kl_structs import CTL, ctl_beat, ctl_valid, pack_ctl, random_ctl

CLK_NS = 10
LANES = 16
BEATS = 16
N_M = 16
Q = 64
MSG_LATENCY = 24
DEC_LATENCY = 24
PAIR_BITS = 14
MSG_BITS = N_M * PAIR_BITS + 5
COST_MAX = 255

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = Path(os.environ.get("KL_BUILD_DIR", REPO / "build")) / "dv" / "kl_vnu"
SOURCES = ["rtl/kl_vnu.f"]


# lane flags and flat intrinsic costs, read-only because the slots of every test share them
NO = np.zeros(LANES, dtype=bool)
YES = np.ones(LANES, dtype=bool)
FLAT0 = np.zeros((LANES, Q), dtype=np.int64)
FLAT255 = np.full((LANES, Q), 255)
for shared in (NO, YES, FLAT0, FLAT255):
    shared.setflags(write=False)


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def pack_costs(costs):
    """costs: (16, 4) -> kl_lane_costs_t."""
    word = 0
    for lane in range(LANES):
        for j in range(4):
            word |= int(costs[lane][j]) << ((lane * 4 + j) * 8)
    return word


def pack_msgs(sym, cost, found):
    """sym, cost: (16, 16), found: (16,) -> kl_msg_t [LANES-1:0]."""
    word = 0
    for lane in range(LANES):
        msg = int(found[lane])
        for entry in range(N_M):
            msg |= ((int(sym[lane][entry]) << 8) | int(cost[lane][entry])) << (5 + entry * PAIR_BITS)
        word |= msg << (lane * MSG_BITS)
    return word


def pack_bits(flags):
    return sum(int(bool(flag)) << lane for lane, flag in enumerate(flags))


def unpack_pairs(word):
    pairs = [(word >> (lane * PAIR_BITS)) & 0x3FFF for lane in range(LANES)]
    return [pair >> 8 for pair in pairs], [pair & 0xFF for pair in pairs]


def unpack_syms(word):
    return [(word >> (lane * 6)) & 0x3F for lane in range(LANES)]


# stimulus


def stored_message(rng, offset, found=None):
    """A check-to-variable message as the check node leaves it: found real entries
    with distinct symbols, costs from 0 up, then fillers at the missing cost."""
    if found is None:
        found = 16 if rng.random() < 0.6 else rng.randrange(1, 17)
    real = rng.sample(range(Q), found)
    costs = sorted([0] + [rng.choice((rng.randrange(256), rng.randrange(40))) for _ in range(found - 1)])
    fillers = [symbol for symbol in range(Q) if symbol not in real][: N_M - found]
    sym = np.array(real + fillers)
    cost = np.array(costs + [0] * (N_M - found))
    missing = ems.missing_cost(cost, found, offset)
    cost[found:] = missing
    return sym, cost, found


def messages(rng, offset, found=None, draw=stored_message):
    parts = [draw(rng, offset, found) for _ in range(LANES)]
    return (
        np.array([part[0] for part in parts]),
        np.array([part[1] for part in parts]),
        np.array([part[2] for part in parts]),
    )


def intrinsic_costs(rng, kind=None):
    kind = kind or rng.choice(("llr", "llr", "weak", "random", "flat"))
    if kind == "llr":
        llr = np.array([[rng.randint(-127, 127) for _ in range(6)] for _ in range(LANES)])
        return ems.intrinsic(llr)
    if kind == "weak":
        llr = np.array([[rng.randint(-4, 4) for _ in range(6)] for _ in range(LANES)])
        return ems.intrinsic(llr)
    if kind == "random":
        return np.array([[rng.randrange(256) for _ in range(Q)] for _ in range(LANES)])
    return np.full((LANES, Q), rng.choice((0, 7, 255)))


def msg_slot(rng, icost=None, uniform=None, shorten=None, offset=None, found=None):
    offset = rng.randrange(256) if offset is None else offset
    sym, cost, fnd = messages(rng, offset, found)
    return {
        "icost": intrinsic_costs(rng) if icost is None else icost,
        "sym": sym,
        "cost": cost,
        "found": fnd,
        "uniform": np.array([rng.random() < 0.2 for _ in range(LANES)]) if uniform is None else uniform,
        "shorten": np.array([rng.random() < 0.1 for _ in range(LANES)]) if shorten is None else shorten,
        "offset": offset,
    }


def dec_slot(rng, icost=None, uniform=None, shorten=None, offset=None, found=None):
    slot = msg_slot(rng, icost, uniform, shorten, offset, found)
    new_sym, new_cost, new_found = messages(rng, slot["offset"], found)
    slot.update({"new_sym": new_sym, "new_cost": new_cost, "new_found": new_found})
    return slot


def with_second(rng, slot, uniform2=None, found=None, high=False):
    """Adds the column's second other message to a slot, as for a column of weight 3."""
    draw = high_message if high else stored_message
    slot["sym2"], slot["cost2"], slot["found2"] = messages(rng, slot["offset"], found, draw)
    slot["uniform2"] = np.array([rng.random() < 0.2 for _ in range(LANES)]) if uniform2 is None else uniform2
    return slot


def high_message(rng, offset, found=None):
    """A stored message whose entries after the first are all expensive."""
    if found is None:
        found = rng.randrange(1, 17)
    real = rng.sample(range(Q), found)
    costs = sorted([0] + [rng.randrange(150, 256) for _ in range(found - 1)])
    fillers = [symbol for symbol in range(Q) if symbol not in real][: N_M - found]
    cost = np.array(costs + [0] * (N_M - found))
    cost[found:] = ems.missing_cost(cost, found, offset)
    return np.array(real + fillers), cost, found


def weight3(slot):
    return "sym2" in slot


def tie_lists(slot, costs, founds):
    """Sets the named lists to 16 found entries, every one at cost 0."""
    for name in costs:
        slot[name] = np.zeros((LANES, N_M), dtype=np.int64)
    for name in founds:
        slot[name] = np.full(LANES, N_M)
    return slot


def priced(sym, cost, found, uniform, offset):
    """Cost of every symbol under a stored message, (16, 64)."""
    table = np.zeros((LANES, Q), dtype=np.int64)
    for lane in range(LANES):
        if uniform[lane]:
            continue
        missing = min(COST_MAX, int(cost[lane][found[lane] - 1]) + offset)
        table[lane, :] = missing
        for entry in range(found[lane]):
            table[lane, sym[lane][entry]] = cost[lane][entry]
    return table


def other_costs(slot):
    """R1 + R2 of both other messages, (16, 64)."""
    first = priced(slot["sym"], slot["cost"], slot["found"], slot["uniform"], slot["offset"])
    return first + priced(*second_message(slot), slot["offset"])


def three_term_message(slot):
    """c(a) = min(255, I(a) + R1(a) + R2(a)), the 16 best by (cost, symbol), normalized."""
    total = np.minimum(np.asarray(slot["icost"], dtype=np.int64) + other_costs(slot), COST_MAX)
    sym = np.zeros((LANES, N_M), dtype=np.int64)
    cost = np.zeros((LANES, N_M), dtype=np.int64)
    for lane in range(LANES):
        if slot["shorten"][lane]:
            sym[lane] = np.arange(N_M)
            cost[lane] = [0] + [COST_MAX] * (N_M - 1)
            continue
        order = sorted(range(Q), key=lambda symbol: (total[lane][symbol], symbol))[:N_M]
        sym[lane] = order
        cost[lane] = total[lane][order] - total[lane][order[0]]
    return sym, cost


def four_term_decision(slot):
    """argmin of I + R_new + R_other1 + R_other2 without saturation, the lower symbol on ties."""
    never = np.zeros(LANES, dtype=bool)
    total = np.asarray(slot["icost"], dtype=np.int64)
    total = total + priced(slot["new_sym"], slot["new_cost"], slot["new_found"], never, slot["offset"])
    total = total + other_costs(slot)
    return [0 if slot["shorten"][lane] else int(np.argmin(total[lane])) for lane in range(LANES)]


def second_message(slot):
    return slot["sym2"], slot["cost2"], slot["found2"], slot["uniform2"]


def expected_message(slot):
    sym, cost, found = ems.vn_message(
        slot["icost"], slot["sym"], slot["cost"], slot["found"], slot["uniform"], slot["shorten"], slot["offset"]
    )
    assert (found == N_M).all()
    if not weight3(slot):
        return sym, cost

    # model, against the rule by hand and against weight 2
    sym3, cost3, found = ems.vn_message(
        slot["icost"], slot["sym"], slot["cost"], slot["found"], slot["uniform"], slot["shorten"], slot["offset"],
        second=second_message(slot),
    )
    assert (found == N_M).all()
    by_hand = three_term_message(slot)
    assert np.array_equal(by_hand[0], sym3) and np.array_equal(by_hand[1], cost3)
    alone = slot["uniform2"]
    assert np.array_equal(sym3[alone], sym[alone]) and np.array_equal(cost3[alone], cost[alone])
    return sym3, cost3


def expected_decision(slot):
    never = np.zeros(LANES, dtype=bool)
    arguments = (
        slot["icost"],
        slot["new_sym"],
        slot["new_cost"],
        slot["new_found"],
        never,
        slot["sym"],
        slot["cost"],
        slot["found"],
        slot["uniform"],
        slot["shorten"],
        slot["offset"],
    )
    decided = ems.decision(*arguments)
    if not weight3(slot):
        return decided

    decided3 = ems.decision(*arguments, third=second_message(slot))
    assert decided3.tolist() == four_term_decision(slot)
    alone = slot["uniform2"]
    assert np.array_equal(decided3[alone], decided[alone])
    return decided3


# driver


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.rst_n.value = 0
    for name in (
        "msg_in_ctl", "msg_in_cost", "msg_in_other", "msg_in_uniform", "msg_in_other2", "msg_in_uniform2",
        "msg_in_shorten", "msg_in_offset",
        "dec_in_ctl", "dec_in_cost", "dec_in_new", "dec_in_other", "dec_in_uniform", "dec_in_other2",
        "dec_in_uniform2", "dec_in_shorten", "dec_in_offset",
    ):
        getattr(dut, name).value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def schedule(count, rng, gap_chance):
    steps = []
    for index in range(count):
        if index and rng.random() < gap_chance:
            steps += [None] * rng.randrange(1, 20)
        steps += [(index, beat) for beat in range(BEATS)]
    return steps


def noise(rng, bits):
    return rng.getrandbits(bits)


def drive_second(port, flags, slot, side):
    """Drives the second other message of beat 0. A slot of a weight-2 column leaves it
    absent, with noise on the message, drawn from a generator of its own so that the
    stimulus of the other ports does not depend on it."""
    if weight3(slot):
        port.value = pack_msgs(slot["sym2"], slot["cost2"], slot["found2"])
        flags.value = pack_bits(slot["uniform2"])
    else:
        port.value = noise(side, LANES * MSG_BITS)
        flags.value = (1 << LANES) - 1


def drive_msg(dut, slots, step, rng, side):
    if step is None:
        ctl = random_ctl(rng, 0, rng.randrange(BEATS))
        dut.msg_in_ctl.value = ctl
        dut.msg_in_cost.value = noise(rng, LANES * 32)
        return ctl
    index, beat = step
    slot = slots[index]
    ctl = pack_ctl(1, beat, index % 24, 3 + index % 22, index % 16)
    dut.msg_in_ctl.value = ctl
    dut.msg_in_cost.value = pack_costs(slot["icost"][:, 4 * beat : 4 * beat + 4])
    if beat == 0:
        dut.msg_in_other.value = pack_msgs(slot["sym"], slot["cost"], slot["found"])
        dut.msg_in_uniform.value = pack_bits(slot["uniform"])
        dut.msg_in_shorten.value = pack_bits(slot["shorten"])
        dut.msg_in_offset.value = slot["offset"]
        drive_second(dut.msg_in_other2, dut.msg_in_uniform2, slot, side)
    elif beat == 1:
        # the beat-0 inputs are only sampled on beat 0
        dut.msg_in_other2.value = noise(side, LANES * MSG_BITS)
        dut.msg_in_uniform2.value = noise(side, LANES)
        dut.msg_in_other.value = noise(rng, LANES * MSG_BITS)
        dut.msg_in_uniform.value = noise(rng, LANES)
        dut.msg_in_shorten.value = noise(rng, LANES)
        dut.msg_in_offset.value = noise(rng, 8)
    return ctl


def drive_dec(dut, slots, step, rng, side):
    if step is None:
        ctl = random_ctl(rng, 0, rng.randrange(BEATS))
        dut.dec_in_ctl.value = ctl
        dut.dec_in_cost.value = noise(rng, LANES * 32)
        return ctl
    index, beat = step
    slot = slots[index]
    ctl = pack_ctl(1, beat, index % 24, 3 + index % 22, (index * 7) % 16)
    dut.dec_in_ctl.value = ctl
    dut.dec_in_cost.value = pack_costs(slot["icost"][:, 4 * beat : 4 * beat + 4])
    if beat == 0:
        dut.dec_in_new.value = pack_msgs(slot["new_sym"], slot["new_cost"], slot["new_found"])
        dut.dec_in_other.value = pack_msgs(slot["sym"], slot["cost"], slot["found"])
        dut.dec_in_uniform.value = pack_bits(slot["uniform"])
        dut.dec_in_shorten.value = pack_bits(slot["shorten"])
        dut.dec_in_offset.value = slot["offset"]
        drive_second(dut.dec_in_other2, dut.dec_in_uniform2, slot, side)
    elif beat == 1:
        dut.dec_in_other2.value = noise(side, LANES * MSG_BITS)
        dut.dec_in_uniform2.value = noise(side, LANES)
        dut.dec_in_new.value = noise(rng, LANES * MSG_BITS)
        dut.dec_in_other.value = noise(rng, LANES * MSG_BITS)
        dut.dec_in_uniform.value = noise(rng, LANES)
        dut.dec_in_shorten.value = noise(rng, LANES)
        dut.dec_in_offset.value = noise(rng, 8)
    return ctl


async def run_slots(dut, rng, msg_slots=(), dec_slots=(), gap_chance=0.0):
    """Drive both paths at once and check every output against the model."""
    msg_steps = schedule(len(msg_slots), rng, gap_chance)
    dec_steps = schedule(len(dec_slots), rng, gap_chance)
    cycles = max(len(msg_steps), len(dec_steps)) + max(MSG_LATENCY, DEC_LATENCY) + 2

    msg_driven, msg_seen, dec_driven, dec_seen = [], [], [], []
    msg_out = [[None] * BEATS for _ in msg_slots]
    dec_out = [None for _ in dec_slots]
    msg_index = -1
    dec_index = -1
    side = random.Random(seed() * 7919 + len(msg_slots) + 1000 * len(dec_slots))
    for cycle in range(cycles):
        await FallingEdge(dut.clk)

        # outputs of this cycle
        ctl = int(dut.msg_out_ctl.value)
        msg_seen.append(ctl)
        if ctl_valid(ctl):
            msg_index += ctl_beat(ctl) == 0
            msg_out[msg_index][ctl_beat(ctl)] = unpack_pairs(int(dut.msg_out_pair.value))
        ctl = int(dut.dec_out_ctl.value)
        dec_seen.append(ctl)
        if ctl_valid(ctl):
            dec_index += 1
            dec_out[dec_index] = unpack_syms(int(dut.dec_out_sym.value))

        # inputs of this cycle
        step = msg_steps[cycle] if cycle < len(msg_steps) else None
        msg_driven.append(drive_msg(dut, msg_slots, step, rng, side))
        step = dec_steps[cycle] if cycle < len(dec_steps) else None
        dec_driven.append(drive_dec(dut, dec_slots, step, rng, side))

    # control words, delayed exactly
    for cycle in range(MSG_LATENCY, cycles):
        assert msg_seen[cycle] == msg_driven[cycle - MSG_LATENCY], f"cycle {cycle}: msg_out_ctl {msg_seen[cycle]:#x}"
    for cycle in range(DEC_LATENCY, cycles):
        expected = decision_ctl(dec_driven[cycle - DEC_LATENCY])
        assert dec_seen[cycle] == expected, f"cycle {cycle}: dec_out_ctl {dec_seen[cycle]:#x}, expected {expected:#x}"

    # data
    for index, slot in enumerate(msg_slots):
        sym, cost = expected_message(slot)
        for lane in range(LANES):
            got_sym = [msg_out[index][beat][0][lane] for beat in range(BEATS)]
            got_cost = [msg_out[index][beat][1][lane] for beat in range(BEATS)]
            second = (
                f" uniform2 {slot['uniform2'][lane]} found2 {slot['found2'][lane]}" if weight3(slot) else ""
            )
            assert got_sym == sym[lane].tolist() and got_cost == cost[lane].tolist(), (
                f"message {index} lane {lane}: uniform {slot['uniform'][lane]} shorten {slot['shorten'][lane]} "
                f"offset {slot['offset']} found {slot['found'][lane]}{second}\n"
                f"  got      {list(zip(got_sym, got_cost))}\n  expected {list(zip(sym[lane].tolist(), cost[lane].tolist()))}"
            )
    for index, slot in enumerate(dec_slots):
        expected = expected_decision(slot)
        assert dec_out[index] == expected.tolist(), (
            f"decision {index}{' (weight 3)' if weight3(slot) else ''}: got {dec_out[index]}, expected {expected.tolist()}"
        )
    return len(msg_slots), len(dec_slots)


def decision_ctl(ctl):
    """The decision path's control word: valid on beat 0 alone."""
    if ctl_valid(ctl) and ctl_beat(ctl) == 0:
        return ctl
    return ctl & ~(1 << (CTL.width - 1))


# tests


@cocotb.test(timeout_time=12000 * CLK_NS, timeout_unit="ns")
async def random_messages(dut):
    rng = random.Random(seed())
    await start(dut)
    msg = [msg_slot(rng) for _ in range(150)]
    dec = [dec_slot(rng) for _ in range(150)]
    await run_slots(dut, rng, msg, dec, gap_chance=0.3)


@cocotb.test(timeout_time=6000 * CLK_NS, timeout_unit="ns")
async def back_to_back(dut):
    rng = random.Random(seed() + 1)
    await start(dut)
    msg = [msg_slot(rng) for _ in range(200)]
    dec = [dec_slot(rng) for _ in range(200)]
    await run_slots(dut, rng, msg, dec, gap_chance=0.0)


@cocotb.test(timeout_time=3000 * CLK_NS, timeout_unit="ns")
async def short_found_counts(dut):
    rng = random.Random(seed() + 2)
    await start(dut)
    msg = [msg_slot(rng, uniform=NO, shorten=NO, found=found) for found in (1, 1, 2, 3, 4, 5, 8, 15) for _ in range(4)]
    dec = [dec_slot(rng, shorten=NO, found=found) for found in (1, 1, 2, 3, 4, 5, 8, 15) for _ in range(4)]
    await run_slots(dut, rng, msg, dec)


@cocotb.test(timeout_time=2000 * CLK_NS, timeout_unit="ns")
async def uniform_first_iteration(dut):
    """A uniform message gives 0 to every symbol: an offset far above the spread of
    the intrinsic costs must not show up as missing costs."""
    rng = random.Random(seed() + 3)
    await start(dut)
    msg = []
    for offset in (200, 255, 120, 64):
        for _ in range(4):
            slot = msg_slot(rng, icost=intrinsic_costs(rng, "weak"), uniform=YES, shorten=NO, offset=offset)
            msg.append(slot)
            # the case tells the two apart: a list of 16 symbols at cost 0 would price every other symbol at the offset
            as_list = ems.vn_message(
                slot["icost"], np.tile(np.arange(N_M), (LANES, 1)), np.zeros((LANES, N_M), dtype=np.int64),
                np.full(LANES, N_M), NO, NO, offset,
            )
            assert not np.array_equal(as_list[0], expected_message(slot)[0])
    dec = [dec_slot(rng, icost=intrinsic_costs(rng, "weak"), uniform=YES, shorten=NO, offset=200) for _ in range(16)]
    await run_slots(dut, rng, msg, dec)


@cocotb.test(timeout_time=2000 * CLK_NS, timeout_unit="ns")
async def shortened(dut):
    rng = random.Random(seed() + 4)
    await start(dut)
    msg = [msg_slot(rng, shorten=YES) for _ in range(4)]
    msg += [msg_slot(rng, shorten=np.array([lane % 2 == 1 for lane in range(LANES)])) for _ in range(4)]
    dec = [dec_slot(rng, shorten=YES) for _ in range(4)]
    dec += [dec_slot(rng, shorten=np.array([lane % 3 == 0 for lane in range(LANES)])) for _ in range(4)]
    await run_slots(dut, rng, msg, dec)


@cocotb.test(timeout_time=2000 * CLK_NS, timeout_unit="ns")
async def ties(dut):
    rng = random.Random(seed() + 5)
    await start(dut)
    msg = [
        msg_slot(rng, icost=FLAT0, uniform=YES, shorten=NO),
        msg_slot(rng, icost=FLAT255, uniform=NO, shorten=NO, offset=255),
        msg_slot(rng, icost=FLAT255, uniform=YES, shorten=NO),
        msg_slot(rng, icost=np.array([[rng.choice((3, 4)) for _ in range(Q)] for _ in range(LANES)]), shorten=NO),
    ]
    dec = [
        dec_slot(rng, icost=FLAT0, uniform=YES, shorten=NO),
        dec_slot(rng, icost=FLAT255, uniform=NO, shorten=NO, offset=255),
        dec_slot(rng, icost=np.array([[rng.choice((3, 4)) for _ in range(Q)] for _ in range(LANES)]), shorten=NO),
    ]
    # new messages whose whole list sits at cost 0 tie 16 symbols
    for offset in (0, 9):
        slot = dec_slot(rng, icost=FLAT0, uniform=YES, shorten=NO, offset=offset)
        dec.append(tie_lists(slot, ["new_cost"], ["new_found"]))
    await run_slots(dut, rng, msg, dec)


# columns of weight 3


def every_pair_of_flags(rng):
    """Per lane uniform and uniform2, each of the four combinations on four lanes, shuffled."""
    combos = [(first, second) for first in (False, True) for second in (False, True)] * (LANES // 4)
    rng.shuffle(combos)
    return np.array([combo[0] for combo in combos]), np.array([combo[1] for combo in combos])


@cocotb.test(timeout_time=12000 * CLK_NS, timeout_unit="ns")
async def random_weight3(dut):
    rng = random.Random(seed() + 10)
    await start(dut)
    msg = [with_second(rng, msg_slot(rng)) for _ in range(150)]
    dec = [with_second(rng, dec_slot(rng)) for _ in range(150)]
    await run_slots(dut, rng, msg, dec, gap_chance=0.3)


@cocotb.test(timeout_time=6000 * CLK_NS, timeout_unit="ns")
async def mixed_weights_back_to_back(dut):
    """Weight-2 and weight-3 slots in random order with no gap, so every slot meets the
    previous one's second message still in the pipeline."""
    rng = random.Random(seed() + 11)
    await start(dut)
    msg = [with_second(rng, msg_slot(rng)) if rng.random() < 0.5 else msg_slot(rng) for _ in range(200)]
    dec = [with_second(rng, dec_slot(rng)) if rng.random() < 0.5 else dec_slot(rng) for _ in range(200)]
    await run_slots(dut, rng, msg, dec)


@cocotb.test(timeout_time=3000 * CLK_NS, timeout_unit="ns")
async def uniform_combinations(dut):
    """Either, both or neither of the other messages uniform, each combination on four
    lanes of every slot, with offsets that make a wrongly priced uniform message visible."""
    rng = random.Random(seed() + 12)
    await start(dut)
    msg = []
    dec = []
    for offset in (0, 40, 200, 255) * 4:
        uniform, uniform2 = every_pair_of_flags(rng)
        msg.append(with_second(rng, msg_slot(rng, intrinsic_costs(rng, "weak"), uniform, NO, offset), uniform2))
        uniform, uniform2 = every_pair_of_flags(rng)
        dec.append(with_second(rng, dec_slot(rng, intrinsic_costs(rng, "weak"), uniform, NO, offset), uniform2))
    await run_slots(dut, rng, msg, dec)


@cocotb.test(timeout_time=3000 * CLK_NS, timeout_unit="ns")
async def missing_symbols_weight3(dut):
    """Short lists in both other messages, so most symbols take a missing cost from each."""
    rng = random.Random(seed() + 13)
    await start(dut)
    msg = []
    dec = []
    for found, found2 in ((1, 1), (1, 16), (16, 1), (2, 3), (5, 8), (15, 4), (3, None), (None, 2)):
        for offset in (0, 17, 255):
            msg.append(with_second(rng, msg_slot(rng, uniform=NO, shorten=NO, offset=offset, found=found), NO, found2))
            dec.append(with_second(rng, dec_slot(rng, uniform=NO, shorten=NO, offset=offset, found=found), NO, found2))
    await run_slots(dut, rng, msg, dec)


@cocotb.test(timeout_time=3000 * CLK_NS, timeout_unit="ns")
async def saturation_weight3(dut):
    """Three terms that pass 255 only together, and up to 765 before the message path
    saturates, and four-term decision sums up to 1020, which must not wrap."""
    rng = random.Random(seed() + 14)
    await start(dut)
    msg = []
    dec = []
    for _ in range(6):
        icost = np.array([[rng.randrange(60, 256) for _ in range(Q)] for _ in range(LANES)])
        offset = rng.choice((80, 150, 255))
        slot = msg_slot(rng, icost=icost, uniform=NO, shorten=NO, offset=offset)
        msg.append(with_second(rng, slot, NO, high=True))
        slot = dec_slot(rng, icost=icost, uniform=NO, shorten=NO, offset=offset)
        dec.append(with_second(rng, slot, NO, high=True))
    for offset in (255, 200):
        msg.append(with_second(rng, msg_slot(rng, icost=FLAT255, uniform=NO, shorten=NO, offset=offset), NO, high=True))
        dec.append(with_second(rng, dec_slot(rng, icost=FLAT255, uniform=NO, shorten=NO, offset=offset), NO, high=True))
    # 85 + 85 + 85 sits exactly on 255 and 86 + 85 + 85 one above
    for third in (85, 86):
        icost = np.array([[rng.choice((third, 255)) for _ in range(Q)] for _ in range(LANES)])
        slot = msg_slot(rng, icost=icost, uniform=NO, shorten=NO, offset=85, found=1)
        msg.append(with_second(rng, slot, NO, found=1))
    # the new message's own high list, so that every term of the decision is large
    for _ in range(4):
        slot = dec_slot(rng, icost=FLAT255, uniform=NO, shorten=NO, offset=255)
        slot["new_sym"], slot["new_cost"], slot["new_found"] = messages(rng, 255, draw=high_message)
        dec.append(with_second(rng, slot, NO, high=True))
    await run_slots(dut, rng, msg, dec)


@cocotb.test(timeout_time=2000 * CLK_NS, timeout_unit="ns")
async def ties_weight3(dut):
    """Equal sums over many symbols: the lower symbol must win in both paths."""
    rng = random.Random(seed() + 15)
    await start(dut)
    msg = []
    dec = []
    for offset in (0, 1, 9):
        # every list at cost 0 with no offset ties every symbol the lists share
        slot = with_second(rng, msg_slot(rng, icost=FLAT0, uniform=NO, shorten=NO, offset=offset), NO)
        msg.append(tie_lists(slot, ["cost", "cost2"], ["found", "found2"]))
        slot = with_second(rng, dec_slot(rng, icost=FLAT0, uniform=NO, shorten=NO, offset=offset), NO)
        dec.append(tie_lists(slot, ["cost", "cost2", "new_cost"], ["found", "found2", "new_found"]))
    small = np.array([[rng.choice((3, 4)) for _ in range(Q)] for _ in range(LANES)])
    msg.append(with_second(rng, msg_slot(rng, icost=small, uniform=NO, shorten=NO, offset=1), NO, found=16))
    dec.append(with_second(rng, dec_slot(rng, icost=small, uniform=YES, shorten=NO, offset=1), YES))
    dec.append(with_second(rng, dec_slot(rng, icost=small, uniform=NO, shorten=NO, offset=1), NO, found=16))
    await run_slots(dut, rng, msg, dec)


@cocotb.test(timeout_time=2000 * CLK_NS, timeout_unit="ns")
async def shortened_weight3(dut):
    rng = random.Random(seed() + 16)
    await start(dut)
    alternate = np.array([lane % 2 == 1 for lane in range(LANES)])
    msg = [with_second(rng, msg_slot(rng, shorten=YES)) for _ in range(4)]
    msg += [with_second(rng, msg_slot(rng, shorten=alternate)) for _ in range(4)]
    dec = [with_second(rng, dec_slot(rng, shorten=YES)) for _ in range(4)]
    dec += [with_second(rng, dec_slot(rng, shorten=~alternate)) for _ in range(4)]
    await run_slots(dut, rng, msg, dec)


def run(name, sim=None):
    kl_sim.run_cocotb(
        toplevel="kl_vnu",
        sources=SOURCES,
        test_module="test_kl_vnu",
        test_dir=HERE,
        build_dir=BUILD / name,
        seed=3,
        sim=sim,
        timeout_s=1200,
    )


@pytest.mark.unit
def test_kl_vnu():
    run("default")


@pytest.mark.unit
def test_kl_vnu_verilator():
    run("verilator", sim="verilator")
