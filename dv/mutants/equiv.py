#!/usr/bin/env python3
"""Prove a mutant equivalent to the clean RTL from reset with eqy, by induction or PDR."""

import argparse
import csv
import hashlib
import io
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

from run import HERE, OUT, REPO, TABLE, find_line, prepare, read_table, row_file, wait_cpu

sys.path.insert(0, str(REPO / "tools"))
import kl_sim  # noqa: E402

SOURCES = ["rtl/klatovy_ldpc.f"]
RAMS = ("kl_ram_sp", "kl_ram_1r1w")
DIGESTS = HERE / "equiv_digests.csv"
# eqy's own job count, and the CPU seconds of each row's last proof
EQY_JOBS = 1
LAST_CPU = {}
DIGESTS_HEADER = (
    "# Digest of what each equivalence proof of mutants.csv read: the RTL files of the compared\n"
    "# module and everything below it, the packages they use, the row's change and the proof's\n"
    "# settings in equiv.py. Written by equiv.py --record after a proof, and checked by run.py,\n"
    "# which proves a row again when its digest no longer matches.\n"
)

# Every net inside the module is left unmatched, so eqy compares only the ports
# and each output gets a partition with all the state behind it. The wrapper
# eq_top holds reset in the first cycle. The RAM wrappers stay black boxes, whose
# inputs are compared and whose read data is one free input for both copies. SAT temporal induction settles most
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

# A row whose mutant reorders the undefined constants cannot pair them by number.
# It ties each one to zero in both copies instead, so its proof covers that value only.
UNDEFINED_ZERO = """\
setundef -zero
setundef -undriven -expose
setundef -zero -init"""

# A row listed here is proved the other way round: every net keeps its name in
# both copies but the mutated register, the registers that guard its reads and
# the logic between them, so eqy cuts the design at the matched nets and takes
# them as equal. A matched register is a free input of every partition that reads
# it, so registers without a reset may hold any value there. The unmatched
# registers stay inside their partitions, and reset is a free input from the
# first cycle, so every run that begins with reset is covered. The partitions are
# smaller, but each must hold by itself. SAT induction is tried first, and PDR
# takes a partition whose invariant is longer than the induction depth. A row
# whose unmatched state reaches a wide partition (the entry table of M08) runs
# PDR first, because SAT induction cannot close it at any depth and only burns
# its time limit there.
#
# merge joins the bit partitions of the named nets into one partition each. A
# module with a wide code table input otherwise spends most of its time reading
# thousands of small partitions.
#
# masked names an output that is compared only while its valid is high, in
# both copies alike, because the consumer reads it only then. A valid with one
# bit per store masks the output's element of that store. Its port is then merged
# into one partition, because the valid bits leave on the port itself, and a bit
# partition would take them as free inputs of the masked elements.
UNMATCHED = {
    "M08": {"nets": ["walk_q", "walk_done", "walk_weight", "state_q"], "order": ("pdr", "sat")},
    "M12": {
        "nets": ["syn_iter_q", "g_end*exhausted", "finish_status", "state_q"],
        "merge": ["land_pad", "row_base_pad", "row_weight_pad", "processed_pad", "table_q"],
    },
    "M15": {
        "nets": ["failed_q", "state_q", "fetched_status", "fetched_valid"],
        "masked": {"fetched_status": "fetched_valid"},
    },
    "M24": {
        "nets": ["group_col_word_q", "group_valid_q"],
        "merge": ["pair", "old_parts", "ctx_wr", "ctx_new", "ctx_q", "code_q", "g_add"],
    },
    "M28": {
        "nets": ["info_beats_q", "next_info", "next_shift", "next_keep", "state_q"],
        "merge": ["code_q", "hdr_q"],
        "purge": True,
    },
    "M29": {"nets": ["eng_term_q", "eng_term_valid_q"]},
    "M34": {
        "nets": [
            "fetch_valid_q", "fetch_writes_q", "fetch_read_q", "data_valid_q", "data_writes_q", "data_read_q",
            "data_word_q", "data_high_q", "data_reserved_q", "data_clear_q", "data_step_q", "data_source_q",
            "old_count", "sum", "carry", "new_word",
        ],
    },
    "M43": {"nets": ["cmd_d"]},
    "M44": {
        "nets": ["bwd_hit", "store_valid"],
        "masked": {"bwd_hit": "store_valid"},
        "merge": ["store_valid_bwd_hit"],
    },
    "M46": {
        "nets": ["store_dc", "store_valid"],
        "masked": {"store_dc": "store_valid"},
        "merge": ["store_valid_store_dc"],
    },
    "M49": {"nets": ["sum", "q_choice_q", "r_choice_q"], "undefined": UNDEFINED_ZERO},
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
{partition}
{strategies}
"""

STRATEGIES = {
    "sat": "[strategy sat]\nuse sat\ndepth {depth}\ntimeout {timeout}\n",
    "pdr": "[strategy pdr]\nuse sby\nengine abc pdr\nxprop off\ntimeout {timeout}\n",
}

# Every undefined constant and undriven net becomes a free input of its own,
# numbered the same way in both copies, so eqy matches it by name and gold and
# gate see the same value. Should the numbering ever pair two different sources,
# the proof still covers every value the gate can take there. Registers then
# start at zero in both.
UNDEFINED = """\
setundef -anyseq
select -set free t:$anyseq %co:+[Y] t:$anyseq %d
rename -enumerate -pattern eq_undef_% @free
delete t:$anyseq
setundef -undriven -expose
setundef -zero -init"""

MATCHED_SCRIPT = """\
read_slang -D SYNTHESIS --keep-hierarchy {files} --top {top}
hierarchy -top {top}
blackbox {rams}
proc
flatten
memory_map
opt_clean
{undefined}"""

READ_SCRIPT = """\
read_slang -D SYNTHESIS --keep-hierarchy {files} {wrapper} --top eq_top
hierarchy -top eq_top
blackbox {rams}
proc
flatten
memory_map
opt_clean
{undefined}"""

PORTS_SCRIPT = """\
read_slang -D SYNTHESIS {files} --top {top}
prep -top {top}
write_json {out}
"""

HIERARCHY_SCRIPT = """\
read_slang -D SYNTHESIS --keep-hierarchy {files} --top {top}
hierarchy -top {top}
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


def joined(paths):
    return " ".join(map(str, paths))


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


def enum_ports(files, top):
    """Packages that top imports and the enum type of each of its inputs declared with one.

    An enum port takes no plain vector, so the wrapper casts its inputs to the type.
    Other typed ports need no cast and are left alone.
    """
    texts = [Path(path).read_text() for path in files]
    for text in texts:
        found = re.search(rf"^\s*module\s+{top}\b(.*?)\);", text, re.M | re.S)
        if found is None:
            continue
        header = found.group(1)
        types = {}
        for name, port in re.findall(r"^\s*input\s+(\w+)\b.*?(\w+)\s*,?\s*$", header, re.M):
            enum = re.compile(rf"\btypedef\s+enum\b[^;]*\}}\s*{name}\s*;")
            if any(enum.search(other) for other in texts):
                types[port] = name
        imports = re.findall(r"\bimport\s+(\w+)::\*", header) if types else []
        return imports, types
    raise RuntimeError(f"module {top} not found")


def write_masked_wrapper(top, ports, masked, out, files=()):
    """eq_top joins each masked output to its valid and zeroes it while the valid is low.

    The valid leaves only as the top bits of the joined port, through a mux, so the
    valid inside the module stays unmatched and is worked out from its state. A valid
    of N bits splits its output into N equal elements, each zeroed by its own bit.
    """
    valids = set(masked.values())
    imports, types = enum_ports(files, top) if files else ([], {})
    declarations = []
    for name, direction, width in ports:
        if name in masked or name in valids:
            continue
        kind = "input" if direction == "input" else "output"
        declarations.append(f"    {kind} logic [{width - 1}:0] {name}")
    widths = {name: width for name, _, width in ports}
    for name, valid in masked.items():
        top_bit = widths[name] + widths[valid] - 1 if widths[valid] > 1 else widths[name]
        declarations.append(f"    output logic [{top_bit}:0] {valid}_{name}")
    lines = ["module eq_top (", ",\n".join(declarations), ");"]
    if imports:
        lines = ["module eq_top"] + [f"  import {name}::*;" for name in imports] + ["("] + lines[1:]
    for name in list(masked) + sorted(valids):
        lines.append(f"  logic [{widths[name] - 1}:0] dut_{name};")
    connections = []
    for name, direction, _ in ports:
        inner = name in masked or name in valids
        if inner:
            connections.append(f"      .{name}(dut_{name})")
        elif direction == "input" and name in types:
            connections.append(f"      .{name}({types[name]}'({name}))")
        else:
            connections.append(f"      .{name}({name})")
    lines += [f"  {top} dut (", ",\n".join(connections), "  );"]
    for name, valid in masked.items():
        if widths[valid] == 1:
            lines.append(f"  assign {valid}_{name} = dut_{valid} ? {{1'b1, dut_{name}}} : '0;")
            continue
        count, width = widths[valid], widths[name]
        if width % count:
            raise RuntimeError(f"{name} ({width} bits) does not split into {count} elements")
        size = width // count
        lines.append(f"  assign {valid}_{name}[{width + count - 1}:{width}] = dut_{valid};")
        lines.append(f"  for (genvar i = 0; i < {count}; i++) begin : g_{name}")
        lines.append(f"    assign {valid}_{name}[i*{size}+:{size}] = dut_{valid}[i] ? dut_{name}[i*{size}+:{size}] : '0;")
        lines.append("  end")
    lines.append("endmodule")
    out.write_text("\n".join(lines) + "\n")
    return out


def prove(row, out, snapshot, timeout, limit, top=None):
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
        setup = UNMATCHED[row["id"]]
        nets = setup["nets"]
        gate_files = rtl_files(rtl_copy)
        masked = setup.get("masked")
        if masked:
            ports = module_ports(gold_files, top, work)
            wrapper = write_masked_wrapper(top, ports, masked, work / "eq_top.sv", gold_files)
            gold_files = gold_files + [wrapper]
            gate_files = gate_files + [wrapper]
            inner = sorted(set(masked) | set(masked.values()))
            nets = [f"dut.{name}" for name in nets] + [f"dut_{name}" for name in inner]
            top = "eq_top"
        undefined = setup.get("undefined", UNDEFINED)
        if masked or setup.get("purge"):
            # A net with two names (a port wrapper, or an output assigned from a
            # register) can get different drivers in gold and gate, which eqy then
            # takes for two free inputs. Keep one name per net in each copy.
            undefined += "\nopt_clean -purge"
        nomatch = []
        for name in nets:
            nomatch += [f"gold-nomatch {name}*", f"gate-nomatch {name}*"]
        strategies = []
        for name in setup.get("order", ("sat", "pdr")):
            strategies.append(STRATEGIES[name].format(depth=setup.get("depth", 5), timeout=timeout))
        partition = ""
        if setup.get("merge"):
            partition = "\n[partition *]\n" + "\n".join(f"merge {name}*" for name in setup["merge"]) + "\n"
        job.write_text(MATCHED_TEMPLATE.format(
            partition=partition,
            read_gold=MATCHED_SCRIPT.format(undefined=undefined, files=joined(gold_files), top=top, rams=rams),
            read_gate=MATCHED_SCRIPT.format(undefined=undefined, files=joined(gate_files), top=top, rams=rams),
            nomatch="\n".join(nomatch),
            strategies="\n".join(strategies),
        ))
        return run_eqy(row, top, work, job, limit)
    ports = module_ports(gold_files, top, work)
    names = {name for name, _, _ in ports}
    if not {"clk", "rst_n"} <= names:
        return False, f"{row['id']}: {top} has no clk and rst_n ports"
    wrapper = write_wrapper(top, ports, work / "eq_top.sv")
    job.write_text(EQY_TEMPLATE.format(
        read_gold=READ_SCRIPT.format(undefined=UNDEFINED, files=joined(gold_files), wrapper=wrapper, rams=rams),
        read_gate=READ_SCRIPT.format(undefined=UNDEFINED, files=joined(rtl_files(rtl_copy)), wrapper=wrapper, rams=rams),
        timeout=timeout,
    ))
    return run_eqy(row, top, work, job, limit)


def run_eqy(row, top, work, job, limit):
    log = work / "eqy.log"
    with open(log, "w") as out:
        proc = subprocess.Popen(["eqy", "-f", "-j", str(EQY_JOBS), "-d", str(work / "eqy"), str(job)],
                                stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, env=tmp_env())
        code, cpu, expired = wait_cpu(proc, limit)
    text = log.read_text(errors="replace")
    proved = not expired and code == 0 and "Successfully proved designs equivalent" in text
    verdict = "proved equivalent" if proved else ("timed out" if expired else "not proved")
    LAST_CPU[row["id"]] = cpu
    return proved, f"{row['id']}: {top}: {verdict} in {cpu:.0f} s of CPU (log {log})"


def set_eqy_jobs(count):
    global EQY_JOBS
    EQY_JOBS = count


def proof_files(row, rtl_root, work, top=None):
    """The compared module and the RTL files its proof reads, as paths relative to the repository.

    These are the files of the module and of every module below it, and the
    packages that they name, followed through the packages' own imports.
    """
    source, index, _ = find_line(row, rtl_root)
    if source is None:
        raise RuntimeError(f"{row['id']}: the line is gone")
    top = top or enclosing_module(source, index + 1)
    files = rtl_files(rtl_root)
    work.mkdir(parents=True, exist_ok=True)
    out = work / "hierarchy.json"
    script = work / "hierarchy.ys"
    script.write_text(HIERARCHY_SCRIPT.format(files=joined(files), top=top, out=out))
    result = subprocess.run(["yosys", "-q", "-s", str(script)], capture_output=True, text=True, env=tmp_env())
    if result.returncode != 0:
        raise RuntimeError(f"reading the hierarchy of {top} failed:\n{result.stdout}{result.stderr}")
    used = set()
    for module in json.loads(out.read_text())["modules"].values():
        src = module.get("attributes", {}).get("src", "")
        if src:
            used.add(Path(src.split(":")[0]).resolve())
    packages = {}
    for path in files:
        for name in re.findall(r"^\s*package\s+(\w+)\s*;", path.read_text(), re.M):
            packages[name] = path.resolve()
    pending = list(used)
    while pending:
        text = pending.pop().read_text()
        for name in set(re.findall(r"\b(\w+)::", text)):
            if name in packages and packages[name] not in used:
                used.add(packages[name])
                pending.append(packages[name])
    root = rtl_root.resolve()
    missing = [path for path in used if not path.is_relative_to(root)]
    if missing:
        raise RuntimeError(f"{row['id']}: the proof reads files outside the RTL: {missing}")
    return top, sorted("rtl/" + str(path.relative_to(root)) for path in used)


def proof_digest(row, rtl_root, work, top=None):
    """SHA-256 over the files a row's proof reads, its change and its proof settings."""
    top, files = proof_files(row, rtl_root, work, top)
    digest = hashlib.sha256()
    for name in files:
        digest.update(name.encode() + b"\0")
        digest.update((rtl_root / Path(name).relative_to("rtl")).read_bytes() + b"\0")
    settings = {
        "top": top, "old": row["old"].strip(), "new": row["new"].strip(),
        "setup": UNMATCHED.get(row["id"]),
        "scripts": [EQY_TEMPLATE, MATCHED_TEMPLATE, STRATEGIES, UNDEFINED, MATCHED_SCRIPT, READ_SCRIPT],
    }
    digest.update(json.dumps(settings, sort_keys=True).encode())
    return digest.hexdigest(), files


def read_digests(path=DIGESTS):
    if not path.is_file():
        return {}
    body = "".join(line for line in path.read_text().splitlines(True) if not line.startswith("#"))
    return {row["id"]: row for row in csv.DictReader(io.StringIO(body))}


def record_digest(ident, digest, files, path=DIGESTS):
    digests = read_digests(path)
    digests[ident] = {"id": ident, "digest": digest, "files": " ".join(files)}
    out = io.StringIO()
    writer = csv.DictWriter(out, fieldnames=["id", "digest", "files"], lineterminator="\n")
    writer.writeheader()
    writer.writerows(digests[key] for key in sorted(digests))
    path.write_text(DIGESTS_HEADER + out.getvalue())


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
    parser.add_argument("--timeout", type=int, default=600, help="time limit of one partition in seconds")
    parser.add_argument("--limit", type=int, default=5400, help="time limit of the whole run in seconds")
    parser.add_argument("--jobs", "-j", type=int, default=EQY_JOBS, help="partitions that eqy proves at once")
    parser.add_argument("--record", action="store_true",
                        help="write the digest of each proved row into " + DIGESTS.name)
    args = parser.parse_args()
    set_eqy_jobs(args.jobs)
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
        digest, files = proof_digest(rows[ident], snapshot, out / ident / "digest", args.top)
        proved, message = prove(rows[ident], out, snapshot, args.timeout, args.limit, args.top)
        print(message, flush=True)
        failed += not proved
        if proved and args.record:
            record_digest(ident, digest, files)
            print(f"{ident}: digest {digest[:16]} recorded over {len(files)} files", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
