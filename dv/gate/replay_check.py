"""Check of a replayed decode: the bytes the top wrote, rebuilt from its AXI writes, against the model."""

import json
from pathlib import Path

from klmodel import job
from replay_files import CYCLES, EXPECTED, TRACE, WRITES

BEAT = 16
BURST_INCR = 1
SIZE_BEAT = 4


def read_file(folder, name):
    path = Path(folder) / name
    if not path.is_file():
        raise AssertionError(f"{path} is missing")
    return path.read_text()


def rebuild_memory(folder, cycles):
    """Bytes written by strobe, as {address: value or None for unknown}, from the write log.

    W beats follow the order of the AW handshakes, each burst from its own start address.
    """
    problems = []
    bursts = []
    beats = []
    ended = None
    for number, line in enumerate(read_file(folder, WRITES).splitlines(), 1):
        fields = line.split()
        if ended is not None:
            problems.append(f"{WRITES}:{number}: line after the end line")
        elif fields[:1] == ["aw"] and len(fields) == 7:
            _, _, _, address, length, size, burst = fields
            if not all(set(text) <= set("0123456789abcdef") for text in (address, length, size, burst)):
                problems.append(f"{WRITES}:{number}: unknown bits in a write address: {line}")
                continue
            if int(size, 16) != SIZE_BEAT or int(burst, 16) != BURST_INCR:
                problems.append(f"{WRITES}:{number}: not an incrementing burst of 16-byte beats: {line}")
            bursts.append((int(address, 16), int(length, 16) + 1))
        elif fields[:1] == ["w"] and len(fields) == 5:
            beats.append((number, fields[2], fields[3], fields[4]))
        elif fields[:1] == ["end"] and len(fields) == 2:
            ended = int(fields[1])
        elif fields[:1] == ["unknown"]:
            problems.append(f"{WRITES}:{number}: handshake unknown: {line}")
        else:
            problems.append(f"{WRITES}:{number}: unparsed line: {line}")
    if ended is None:
        problems.append(f"{WRITES} has no end line, so the replay ended early")
    elif ended != cycles:
        problems.append(f"the replay ended after {ended} cycles, the recording has {cycles}")

    memory = {}
    position = 0
    for address, length in bursts:
        base = address // BEAT * BEAT
        for beat in range(length):
            if position >= len(beats):
                problems.append(f"the burst at {address:#x} misses beat {beat} of {length}")
                break
            number, data, strobe, last = beats[position]
            position += 1
            if last != ("1" if beat == length - 1 else "0"):
                problems.append(f"{WRITES}:{number}: WLAST {last} on beat {beat} of {length}")
            if set(strobe) - set("0123456789abcdef"):
                problems.append(f"{WRITES}:{number}: unknown strobe {strobe}")
                continue
            strobe = int(strobe, 16)
            for lane in range(BEAT):
                if strobe >> lane & 1:
                    text = data[2 * (BEAT - 1 - lane) : 2 * (BEAT - lane)]
                    known = set(text) <= set("0123456789abcdef")
                    memory[base + beat * BEAT + lane] = int(text, 16) if known else None
    if position != len(beats):
        problems.append(f"{len(beats) - position} write beats without a burst")
    return memory, problems


def read_bytes(memory, address, length):
    return [memory.get(address + offset, "missing") for offset in range(length)]


def compare_bytes(what, seen, expected):
    for offset, (value, want) in enumerate(zip(seen, expected)):
        if value == "missing":
            return [f"{what}: byte {offset} of {len(expected)} was never written"]
        if value is None:
            return [f"{what}: byte {offset} of {len(expected)} is unknown"]
        if value != want:
            return [f"{what}: byte {offset} of {len(expected)} is {value:#04x}, expected {want:#04x}"]
    return []


def check(folder):
    """Returns the list of problems of a replay in folder, empty when it matches the model."""
    cycles = int(read_file(folder, CYCLES).split()[0])
    lines = read_file(folder, TRACE).splitlines()
    problems = []
    if len(lines) != cycles:
        problems.append(f"{TRACE} holds {len(lines)} lines for {cycles} cycles")
    expected = json.loads(read_file(folder, EXPECTED))
    memory, found = rebuild_memory(folder, cycles)
    problems += found
    jobs = expected["jobs"]
    if not jobs:
        problems.append("the recording expects no job")
    allowed = set()

    # completion records in ring order, matched to jobs by ring, index and tag
    cpl_base = expected["cpl_base"]
    size_log2 = expected["cpl_size_log2"]
    pending = {}
    for item in jobs:
        record = item["record"]
        pending.setdefault((record["ring"], record["index"], record["tag"]), []).append(item)
    for position in range(len(jobs)):
        address = cpl_base + job.CPL_BYTES * (position % (1 << size_log2))
        allowed.update(range(address, address + job.CPL_BYTES))
        seen = read_bytes(memory, address, job.CPL_BYTES)
        if any(value in ("missing", None) for value in seen):
            problems += compare_bytes(f"record {position}", seen, bytes(job.CPL_BYTES))
            continue
        record = job.Completion.unpack(bytes(seen))
        if any(job.record_reserved_bits(bytes(seen))):
            problems.append(f"record {position} has reserved bits set")
        if record.phase != job.phase_of(position, size_log2):
            problems.append(f"record {position} ({record}) has the wrong phase")
        candidates = pending.get((record.ring, record.index, record.tag))
        if not candidates:
            problems.append(f"record {position} ({record}) matches no expected job")
            continue
        item = candidates.pop(0)
        want = job.Completion(**item["record"])
        if record.without_phase() != want:
            problems.append(f"record {position} is {record}, expected {want}")

    # output buffers, and nothing written in the guard bytes after them
    for item in jobs:
        tag = item["record"]["tag"]
        address = item["out_addr"]
        if item["write_error"]:
            continue
        data = bytes.fromhex(item["output"]) if item["output"] is not None else b""
        allowed.update(range(address, address + len(data)))
        problems += compare_bytes(f"tag {tag} output", read_bytes(memory, address, len(data)), data)
        tail = range(address + len(data), address + item["out_length"] + item["guard_bytes"])
        written = [where for where in tail if where in memory]
        if written:
            problems.append(f"tag {tag}: {len(written)} bytes written after its output, first at {written[0]:#x}")

    stray = sorted(set(memory) - allowed)
    if stray:
        problems.append(f"{len(stray)} bytes written outside every output and record, first at {stray[0]:#x}")
    return problems
