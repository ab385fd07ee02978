#!/usr/bin/env python3
"""Prove a mutant equivalent to the clean RTL from reset with eqy, by induction or PDR."""

import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

from run import OUT, REPO, TABLE, find_line, prepare, read_table, row_file

sys.path.insert(0, str(REPO / "tools"))
import kl_sim  # noqa: E402

SOURCES = ["rtl/klatovy_ldpc.f"]
RAMS = ("kl_ram_sp", "kl_ram_1r1w")

# Every net inside the module is left unmatched, so eqy compares only the ports
# and each output gets a partition with all the state behind it. The wrapper
# eq_top holds reset in the first cycle. The RAM wrappers stay black boxes, whose
# inputs are compared and whose read data is one free value for both copies, and
# registers start at zero in both copies. SAT temporal induction settles most
# partitions, and ABC's PDR gets the rest. Both are proofs without a bound.
EQY_TEMPLATE = """\
[options]
splitnets on

[gold]
{read_gold}

[gate]
{read_gate}

[match *]
gold-nomatch dut.*
gate-nomatch dut.*
gold-nomatch started
gate-nomatch started

[strategy sat]
use sat
depth 5
timeout {timeout}

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout {timeout}
"""

# A row listed here is proved the other way round: every net keeps its name in
# both copies but the mutated register, the registers that guard its reads and
# the logic between them, so eqy cuts the design at the matched nets and takes
# them as equal. The partitions are smaller, but each must hold by itself.
UNMATCHED = {
    "M29": ["eng_term_q", "eng_term_valid_q"],
}

MATCHED_TEMPLATE = """\
[options]
splitnets on

[gold]
{read_gold}

[gate]
{read_gate}

[match *]
{nomatch}

[strategy sat]
use sat
depth 5
timeout {timeout}

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout {timeout}
"""

MATCHED_SCRIPT = """\
read_slang -D SYNTHESIS --keep-hierarchy {files} --top {top}
hierarchy -top {top}
blackbox {rams}
proc
flatten
memory_map
opt_clean
setundef -zero -init"""

READ_SCRIPT = """\
read_slang -D SYNTHESIS --keep-hierarchy {files} {wrapper} --top eq_top
hierarchy -top eq_top
blackbox {rams}
proc
flatten
memory_map
opt_clean
setundef -zero -init"""

PORTS_SCRIPT = """\
read_slang -D SYNTHESIS {files} --top {top}
prep -top {top}
write_json {out}
"""


def rtl_files(rtl_copy):
    """The shipped file list, with rtl/ replaced by rtl_copy."""
    files, _, _ = kl_sim.expand_sources(SOURCES)
    mapped = []
    for path in files:
        try:
            mapped.append(rtl_copy / Path(path).relative_to(REPO / "rtl"))
        except ValueError:
            mapped.append(Path(path))
    return mapped


def module_ports(files, top, work):
    out = work / "ports.json"
    script = work / "ports.ys"
    script.write_text(PORTS_SCRIPT.format(files=" ".join(map(str, files)), top=top, out=out))
    result = subprocess.run(["yosys", "-q", "-s", str(script)], capture_output=True, text=True, env=tmp_env())
    if result.returncode != 0:
        raise RuntimeError(f"reading {top} failed:\n{result.stdout}{result.stderr}")
    module = json.loads(out.read_text())["modules"][top]
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def write_wrapper(top, ports, out):
    """eq_top holds reset in its first cycle and passes every other port through."""
    declarations = []
    for name, direction, width in ports:
        kind = "input" if direction == "input" else "output"
        declarations.append(f"    {kind} logic [{width - 1}:0] {name}")
    connections = []
    for name, _, _ in ports:
        connections.append(f"      .{name}(rst_n && started)" if name == "rst_n" else f"      .{name}({name})")
    lines = ["module eq_top (", ",\n".join(declarations), ");"]
    lines += ["  logic started = 1'b0;", "  always_ff @(posedge clk) started <= 1'b1;"]
    lines += [f"  {top} dut (", ",\n".join(connections), "  );", "endmodule"]
    out.write_text("\n".join(lines) + "\n")
    return out


def prove(row, out, snapshot, timeout, top=None):
    work = out / row["id"] / "equiv"
    rtl_copy, target, note = prepare(row, work, snapshot)
    if target is None:
        return False, f"{row['id']}: {note}"
    if top is None:
        source, index, _ = find_line(row, snapshot)
        top = enclosing_module(source, index + 1)
    gold_files = rtl_files(snapshot)
    rams = " ".join(f"{name}*" for name in RAMS)
    job = work / "mutant.eqy"
    if row["id"] in UNMATCHED:
        nomatch = []
        for name in UNMATCHED[row["id"]]:
            nomatch += [f"gold-nomatch {name}*", f"gate-nomatch {name}*"]
        job.write_text(MATCHED_TEMPLATE.format(
            read_gold=MATCHED_SCRIPT.format(files=" ".join(map(str, gold_files)), top=top, rams=rams),
            read_gate=MATCHED_SCRIPT.format(files=" ".join(map(str, rtl_files(rtl_copy))), top=top, rams=rams),
            nomatch="\n".join(nomatch),
            timeout=timeout,
        ))
        return run_eqy(row, top, work, job, timeout)
    ports = module_ports(gold_files, top, work)
    names = {name for name, _, _ in ports}
    if not {"clk", "rst_n"} <= names:
        return False, f"{row['id']}: {top} has no clk and rst_n ports"
    wrapper = write_wrapper(top, ports, work / "eq_top.sv")
    job.write_text(EQY_TEMPLATE.format(
        read_gold=READ_SCRIPT.format(files=" ".join(map(str, gold_files)), wrapper=wrapper, rams=rams),
        read_gate=READ_SCRIPT.format(files=" ".join(map(str, rtl_files(rtl_copy))), wrapper=wrapper, rams=rams),
        timeout=timeout,
    ))
    return run_eqy(row, top, work, job, timeout)


def run_eqy(row, top, work, job, timeout):
    log = work / "eqy.log"
    try:
        result = subprocess.run(["eqy", "-f", "-d", str(work / "eqy"), str(job)], capture_output=True,
                                text=True, timeout=4 * timeout, env=tmp_env())
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as err:
        text = err.stdout.decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        code = None
    log.write_text(text)
    proved = code == 0 and "Successfully proved designs equivalent" in text
    verdict = "proved equivalent" if proved else ("timed out" if code is None else "not proved")
    return proved, f"{row['id']}: {top}: {verdict} (log {log})"


def tmp_env():
    import os

    env = dict(os.environ)
    # ABC stalls on a long temporary path when no terminal is set
    env["TMPDIR"] = "/tmp"
    return env


def enclosing_module(path, line_number):
    name = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        found = re.match(r"\s*module\s+(\w+)", line)
        if found:
            name = found.group(1)
        if number >= line_number:
            break
    return name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--out", type=Path, default=OUT)
    parser.add_argument("--top", help="module to compare (default: the one that holds the line)")
    parser.add_argument("--timeout", type=int, default=600, help="time limit of the proof in seconds")
    args = parser.parse_args()
    out = args.out.resolve()
    rows = {row["id"]: row for row in read_table(args.table)[2]}
    failed = 0
    for ident in args.ids:
        # each row keeps its own clean copy, so that rows can be proved side by side
        snapshot = out / ident / "gold" / "rtl"
        if snapshot.exists():
            shutil.rmtree(snapshot)
        shutil.copytree(REPO / "rtl", snapshot)
        if ident not in rows:
            print(f"{ident}: no such row")
            failed += 1
            continue
        if not (REPO / row_file(rows[ident])).is_file():
            print(f"{ident}: {row_file(rows[ident])} is gone")
            failed += 1
            continue
        proved, message = prove(rows[ident], out, snapshot, args.timeout, args.top)
        print(message, flush=True)
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
