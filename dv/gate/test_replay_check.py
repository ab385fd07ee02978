"""The replay check on a small made-up replay: a clean one passes and each fault is reported."""

import json

import pytest

import replay_check
from klmodel import job
from replay_files import CYCLES, EXPECTED, TRACE, WRITES

CPL_BASE = 0x1000
OUT_ADDR = 0x2008
OUTPUT = bytes(range(0x30, 0x36))
RECORD = dict(tag=5, ring=0, status=job.OK, index=0, combined=1, iterations=2, weight=0)


def clean_writes():
    record = job.Completion(phase=1, **RECORD).pack()
    lane = OUT_ADDR % 16
    data = bytes(lane) + OUTPUT + bytes(16 - lane - len(OUTPUT))
    strobe = ((1 << len(OUTPUT)) - 1) << lane
    return [
        f"aw 40 1 {OUT_ADDR:016x} 00 4 1",
        f"w 41 {data[::-1].hex()} {strobe:04x} 1",
        f"aw 50 0 {CPL_BASE:016x} 00 4 1",
        f"w 51 {record[::-1].hex()} ffff 1",
        "end 60",
    ]


def make_replay(folder, writes, cycles=60):
    (folder / CYCLES).write_text(f"{cycles}\n")
    (folder / TRACE).write_text(("0" * 55 + "\n") * 60)
    expected = {
        "cpl_base": CPL_BASE,
        "cpl_size_log2": 2,
        "jobs": [{"record": RECORD, "out_addr": OUT_ADDR, "out_length": len(OUTPUT), "guard_bytes": 4,
                  "output": OUTPUT.hex(), "write_error": False}],
    }
    (folder / EXPECTED).write_text(json.dumps(expected))
    (folder / WRITES).write_text("".join(line + "\n" for line in writes))


def test_clean_replay_passes(tmp_path):
    make_replay(tmp_path, clean_writes())
    assert replay_check.check(tmp_path) == []


def changed(lines, index, old, new):
    lines = list(lines)
    assert old in lines[index]
    lines[index] = lines[index].replace(old, new, 1)
    return lines


FAULTS = {
    "wrong output byte": (lambda w: changed(w, 1, "3534", "3535"), "is 0x35, expected 0x34"),
    "unknown output byte": (lambda w: changed(w, 1, "3534", "35x4"), "is unknown"),
    "output byte not written": (lambda w: changed(w, 1, " 3f00 ", " 3e00 "), "never written"),
    "write in the guard bytes": (lambda w: changed(w, 1, " 3f00 ", " 7f00 "), "after its output"),
    "stray write": (lambda w: changed(w, 1, " 3f00 ", " 3f01 "), "outside every output"),
    "wrong record": (lambda w: changed(w, 3, "0002000000040005", "0003000000040005"), "expected tag=5"),
    "record phase": (lambda w: changed(w, 3, " 8000", " 0000"), "wrong phase"),
    "record missing": (lambda w: w[:2] + w[4:], "record 0: byte 0"),
    "early end": (lambda w: changed(w, 4, "end 60", "end 59"), "ended after 59 cycles"),
    "no end line": (lambda w: w[:4], "no end line"),
    "unknown handshake": (lambda w: w[:4] + ["unknown w 55"] + w[4:], "handshake unknown"),
    "unparsed line": (lambda w: w[:4] + ["wx 55"] + w[4:], "unparsed line"),
    "beat without burst": (lambda w: w[1:], "write beats without a burst"),
}


@pytest.mark.parametrize("fault", FAULTS)
def test_fault_is_reported(tmp_path, fault):
    change, message = FAULTS[fault]
    make_replay(tmp_path, change(clean_writes()))
    problems = replay_check.check(tmp_path)
    assert any(message in problem for problem in problems), problems


@pytest.mark.parametrize("name", [CYCLES, TRACE, EXPECTED, WRITES])
def test_missing_file_fails(tmp_path, name):
    make_replay(tmp_path, clean_writes())
    (tmp_path / name).unlink()
    with pytest.raises(AssertionError, match="is missing"):
        replay_check.check(tmp_path)
