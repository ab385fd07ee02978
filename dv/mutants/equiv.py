#!/usr/bin/env python3
"""Try to prove a surviving mutant equivalent to the clean RTL, with eqy or with a miter in sby."""

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

from run import OUT, TABLE, prepare, read_table

EQY_TEMPLATE = """\
[options]
splitnets on

[gold]
read_slang {gold} --top {top}
prep -top {top}
memory_map

[gate]
read_slang {gate} --top {top}
prep -top {top}
memory_map

[strategy sat]
use sat
depth {depth}

[strategy sby]
use sby
depth {depth}
engine smtbmc bitwuzla
"""


SBY_TEMPLATE = """\
[options]
mode prove

[engines]
{engine}

[script]
read_slang miter_flat.v mutant_check.sv --top mutant_check
prep -top mutant_check

[files]
{formal}/miter_flat.v
{formal}/mutant_check.sv
"""

# Both copies are flattened down to the RAMs, whose ports then become ports of the
# copy, so the miter feeds both copies the same read data while it compares every
# RAM access. That stands in for the RAM contents and keeps the proof small.
MITER_SCRIPT = """\
read_slang --keep-hierarchy {files} --top {top}_gold --top {top}_gate
proc
opt_clean
setattr -mod -unset top
{keep}
flatten
{expose}
miter -equiv -make_outputs -flatten {top}_gold {top}_gate miter
hierarchy -top miter
memory_map
techmap
opt -fast
setundef -zero -init
setundef -zero
opt_clean
write_verilog -noattr {formal}/miter_flat.v
write_json {formal}/miter.json
"""

AIGER_SCRIPT = """\
read_slang {formal}/miter_flat.v {formal}/mutant_check.sv --top mutant_check
prep -top mutant_check
async2sync
chformal -assume -early
formalff -setundef -clk2ff -ff2anyinit
flatten
setundef -undriven -anyseq
opt -fast
techmap
simplemap
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit {formal}/miter.aig
"""

RAMS = ("kl_ram_sp", "kl_ram_1r1w")


def renamed_copy(source, top, suffix, out):
    text = re.sub(rf"\bmodule\s+{top}\b", f"module {top}_{suffix}", source.read_text(), count=1)
    out.write_text(text)
    return out


def write_check(ports, care, out):
    """Reset in the first cycle, then every gold and gate output pair compared.

    care maps a port of the copies to a condition under which it must match; the
    condition names the gold copy's ports.
    """
    local = {name: f"p{index}" for index, (name, _, _) in enumerate(ports)}
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [name[len("gold_"):] for name, direction, _ in ports
               if direction == "output" and name.startswith("gold_")]
    lines = ["module mutant_check ("]
    lines.append(",\n".join(f"    input logic [{width - 1}:0] {local[name]}" for name, width in inputs))
    lines.append(");")
    for name, direction, width in ports:
        if direction == "output":
            lines.append(f"  logic [{width - 1}:0] {local[name]};")
    connections = ",\n".join(f"      .\\{name} ({local[name]})" for name, _, _ in ports)
    lines.append(f"  miter dut (\n{connections}\n  );")
    clock, reset = local["in_clk"], local["in_rst_n"]
    lines += [
        "  logic started = 1'b0;",
        f"  always_ff @(posedge {clock}) started <= 1'b1;",
        "  always_comb begin",
        f"    if (!started) assume ({reset} == 1'b0);",
        f"    if (started && {reset}) begin",
    ]
    names = sorted(outputs, key=len, reverse=True)
    for name in outputs:
        check = f"assert ({local['gold_' + name]} == {local['gate_' + name]});"
        condition = care.get(name)
        if condition:
            condition = re.sub(r"\b(" + "|".join(map(re.escape, names)) + r")\b",
                               lambda found: local["gold_" + found.group(1)], condition)
            check = f"if ({condition}) {check}"
        lines.append(f"      {check}")
    lines += ["    end", "  end", "endmodule", ""]
    out.write_text("\n".join(lines))


def miter_proof(row, work, gold_files, gate_files, top, care, engine):
    target = [path for path in gate_files if re.search(rf"^\s*module\s+{top}\b", path.read_text(), re.M)][0]
    formal = work / "miter"
    formal.mkdir(parents=True, exist_ok=True)
    index = gate_files.index(target)
    gold = renamed_copy(gold_files[index], top, "gold", formal / f"{top}_gold.sv")
    gate = renamed_copy(target, top, "gate", formal / f"{top}_gate.sv")
    files = [path for path in gold_files if path != gold_files[index]] + [gold, gate]
    rams = [name for name in RAMS if any(path.stem == name for path in files)]
    script = formal / "miter.ys"
    script.write_text(MITER_SCRIPT.format(
        files=" ".join(map(str, files)), top=top, formal=formal,
        keep=f"setattr -mod -set keep_hierarchy 1 {' '.join(name + '*' for name in rams)}" if rams else "",
        expose=f"expose -evert -sep __ {' '.join('*/t:' + name + '*' for name in rams)}" if rams else "",
    ))
    result = subprocess.run(["yosys", "-q", "-s", str(script)], capture_output=True, text=True)
    (work / "miter.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        return False, work / "miter.log"
    module = json.loads((formal / "miter.json").read_text())["modules"]["miter"]
    ports = [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()
             if name != "trigger"]
    write_check(ports, care, formal / "mutant_check.sv")
    if engine == "dprove":
        return dprove(work, formal)
    job = formal / "miter.sby"
    job.write_text(SBY_TEMPLATE.format(engine=engine, formal=formal))
    result = subprocess.run(["sby", "-f", "-d", str(formal / "sby"), str(job)], capture_output=True, text=True)
    (work / "sby.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0, work / "sby.log"


def dprove(work, formal):
    """Sequential equivalence of the two copies by ABC's dprove on the miter, after register correspondence."""
    script = formal / "aiger.ys"
    script.write_text(AIGER_SCRIPT.format(formal=formal))
    log = work / "dprove.log"
    result = subprocess.run(["yosys", "-q", "-s", str(script)], capture_output=True, text=True)
    if result.returncode != 0:
        log.write_text(result.stdout + result.stderr)
        return False, log
    # dprove leaves an unsolved miter in its working folder
    result = subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; fold; strash; dprove"],
                            cwd=formal, capture_output=True, text=True)
    log.write_text(result.stdout + result.stderr)
    return "Networks are equivalent" in result.stdout, log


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
    parser.add_argument("--depth", type=int, default=20)
    parser.add_argument("--miter", action="store_true",
                        help="compare the module's outputs from reset in sby instead of running eqy")
    parser.add_argument("--care", action="append", default=[], metavar="OUTPUT=CONDITION",
                        help="compare OUTPUT only where CONDITION holds (miter only)")
    parser.add_argument("--engine", default="dprove",
                        help="dprove (ABC on the miter) or an sby engine such as 'abc pdr'")
    args = parser.parse_args()
    out = args.out.resolve()
    rows = {row["id"]: row for row in read_table(args.table)[2]}
    snapshot = out / "rtl_snapshot"
    failed = 0
    for ident in args.ids:
        row = rows[ident]
        runs = out / ident / "runs.json"
        if not runs.is_file():
            print(f"{ident}: run the mutant first, its file list comes from that run")
            failed += 1
            continue
        gate_files = [Path(name) for name in json.loads(runs.read_text())[0]["files"]]
        work = out / ident / "equiv"
        rtl_copy, target, note = prepare(row, work, snapshot)
        if target is None:
            print(f"{ident}: {note}")
            failed += 1
            continue
        run_copy = out / ident / "rtl"
        gate = [rtl_copy / path.relative_to(run_copy) if path.is_relative_to(run_copy) else path
                for path in gate_files]
        gold = [snapshot / path.relative_to(run_copy) if path.is_relative_to(run_copy) else path
                for path in gate_files]
        top = args.top or enclosing_module(target, int(row["line"]))
        if args.miter:
            care = dict(item.split("=", 1) for item in args.care)
            proved, log = miter_proof(row, work, gold, gate, top, care, args.engine)
            print(f"{ident}: {top}: {'proved equivalent' if proved else 'not proved'} (log {log})")
            failed += not proved
            continue
        job = work / "job.eqy"
        job.write_text(EQY_TEMPLATE.format(gold=" ".join(map(str, gold)), gate=" ".join(map(str, gate)),
                                           top=top, depth=args.depth))
        result = subprocess.run(["eqy", "-f", "-d", str(work / "eqy"), str(job)],
                                capture_output=True, text=True)
        (work / "eqy.log").write_text(result.stdout + result.stderr)
        verdict = "proved equivalent" if result.returncode == 0 else "not proved"
        print(f"{ident}: {top}: {verdict} (log {work / 'eqy.log'})")
        failed += result.returncode != 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
