#!/usr/bin/env python3
"""Draw the RTL lines for mutation testing and append them to the mutant table."""

import argparse
import csv
import hashlib
import io
import re
import subprocess
import sys
from pathlib import Path

from operators import lvalue_span, mask, mutate, split_comment

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.csv"
SCRATCH = REPO / "build" / "mutants"
SEED = "klatovy-ldpc mutants"
PER_CLASS = 15
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "testcase", "status", "note"]

HEADER = """\
# Deliberate test bugs for mutation testing. Each row is applied to a copy of the RTL
# in the build folder and run against its test, never applied to the product itself.
# The lines were drawn with shuf by dv/mutants/draw.py. A row is removed only when it
# does not build or its line is gone, and a later draw only appends rows.
# testcase names the cocotb tests of the test that run against the row (all of them when empty).
# A line that a split moved to a new file has both files in the file column, as old>new.
# status is one of: not run, killed, survived, equivalent, waived (note gives the reason).
# Rows proved equivalent or waived are not simulated, but their line must still be in place.
# An equivalent row keeps its result while the digest that equiv_digests.csv holds for its
# proof matches the files the proof reads. Otherwise run.py proves it again, and a missing
# digest or a proof that does not hold fails the run.
# A simulated row's tests get a watchdog of twice their simulated time on the clean RTL plus
# 20 us. The watchdog firing is a kill, and a wall-clock time-out is not.
"""

EXCLUDED = {"kl_pkg.sv", "kl_ram_1r1w.sv", "kl_ram_sp.sv"}

# The GF tables belong to the first unit that uses them
SPECIAL_UNITS = {"klatovy_ldpc": "top", "kl_gf_exp": "perm", "kl_gf_log": "perm"}

# Units without a testbench of their own are caught by the one that contains them
FALLBACK_TESTS = {
    "layer": "dv/unit/kl_decoder/test_kl_decoder.py::test_kl_decoder",
    "ratematch": "dv/top/test_top.py",
    "tems": "dv/unit/kl_cnp/test_kl_cnp_tems.py::test_kl_cnp_tems",
    "top": "dv/top/test_top.py",
}

DECLARATION = re.compile(
    r"(logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|localparam|parameter|typedef"
    r"|input|output|inout|import|export|module|endmodule|function|endfunction|task|endtask"
    r"|package|endpackage|struct|enum|union|automatic|static|var|const)\b"
)
TYPED_DECLARATION = re.compile(
    r"[A-Za-z_][\w:]*(\s*#\(.*\))?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(=.*)?[;,]$"
)
STATEMENT_WORDS = {"else", "begin", "end", "return", "assign", "default", "unique", "priority",
                   "case", "casez", "casex", "if", "for", "while", "always_ff", "always_comb"}
SKIPPED = re.compile(r"\$(error|fatal|warning|info|display)\b|\b(assert|assume|cover)\b|\bfor\s*\(")
CONDITION = re.compile(r"(?:end\s+)?(?:else\s+)?(?:if|(?:unique\s+|priority\s+)?case[zx]?|while)\s*\(")

CONTROL_PARTS = {
    "state", "st", "fsm", "next", "valid", "vld", "ready", "rdy", "busy", "done", "start", "stall",
    "flush", "abort", "enable", "en", "load", "cnt", "count", "counter", "ptr", "wptr", "rptr",
    "full", "empty", "last", "first", "req", "ack", "grant", "idle", "irq", "pending", "credit",
    "credits", "beat", "iter", "sel", "go", "hold", "wait", "issue", "fire", "push", "pop", "we",
    "re", "kick", "run", "active", "phase", "step", "ctl", "ctrl", "mode", "err", "error", "stop",
    "halt", "pass", "resp", "accept", "take", "handshake", "commit", "drain", "flag", "tick",
    "rst", "reset", "init", "clear", "clr", "end", "eof", "sof", "tlast", "tvalid", "tready",
    "arvalid", "arready", "awvalid", "awready", "wvalid", "wready", "rvalid", "rready", "bvalid",
    "bready", "wlast", "rlast", "cycle", "cycles", "layer", "round", "slot", "job", "jobs",
    "tail", "head", "fetch", "pause", "finish", "flight", "timer", "elapsed", "walk", "age",
    "left", "avail", "level", "room", "fits", "outstanding", "used", "live", "release", "alloc",
    "winner", "seq", "order", "turn",
}


def unit_of(name):
    """Unit of an RTL file: the longest unit name that starts its file name."""
    stem = Path(name).stem
    if stem in SPECIAL_UNITS:
        return SPECIAL_UNITS[stem]
    units = {path.name[3:] for path in (REPO / "dv" / "unit").glob("kl_*")} | set(FALLBACK_TESTS)
    for unit in sorted(units, key=len, reverse=True):
        if stem == f"kl_{unit}" or stem.startswith(f"kl_{unit}_"):
            return unit
    return stem[3:].split("_")[0]


def test_of(unit):
    own = REPO / "dv" / "unit" / f"kl_{unit}" / f"test_kl_{unit}.py"
    if own.is_file():
        node = own.relative_to(REPO).as_posix()
        if re.search(rf"^def test_kl_{unit}\(", own.read_text(), re.M):
            return f"{node}::test_kl_{unit}"
        return node
    return FALLBACK_TESTS.get(unit, "dv/top/test_top.py")


def unit_files():
    files = sorted(REPO.glob("rtl/kl_*.sv")) + [REPO / "rtl" / "klatovy_ldpc.sv"]
    kept = []
    for path in files:
        if not path.is_file() or path.name in EXCLUDED or path.name.endswith("_pkg.sv"):
            continue
        if re.search(r"^\s*package\b", path.read_text(), re.M):
            continue
        kept.append(path)
    return kept


def is_control_name(identifier):
    parts = [part for part in re.split(r"[_.]", identifier.lower()) if part]
    return any(part in CONTROL_PARTS or re.fullmatch(r"(st|cnt|ptr)\d*", part) for part in parts)


def classify(code):
    stripped = code.strip()
    masked = mask(stripped)
    if CONDITION.match(masked):
        return "control"
    target = lvalue_span(masked)
    if target is None:
        names = re.findall(r"[A-Za-z_][\w.]*", masked)
        labelled = re.match(r"[A-Za-z_][\w,\s]*:(?!:)", masked)
        return "control" if labelled or any(is_control_name(name) for name in names) else "datapath"
    lhs = re.match(r"[{\s]*([A-Za-z_][\w.]*)", masked[target[0] :])
    rhs = stripped[target[1] :].strip().rstrip(";,").strip()
    if lhs and is_control_name(lhs.group(1)):
        return "control"
    if re.fullmatch(r"1'[bB][01]", rhs):
        return "control"
    names = re.findall(r"[A-Za-z_][\w.]*", masked[target[1] :])
    boolean = re.search(r"&&|\|\||[=!]=|!|<|>", masked[target[1] :])
    return "control" if boolean and any(is_control_name(name) for name in names) else "datapath"


def eligible_lines(path):
    """(line number, code) of the lines of one file that may be mutated."""
    lines = path.read_text().splitlines()
    result = []
    in_block_comment = False
    skip_depth = 0
    in_header = False
    in_braces = 0
    for number, line in enumerate(lines, start=1):
        code = line
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code[code.index("*/") + 2 :]
            in_block_comment = False
        code = re.sub(r"/\*.*?\*/", " ", code)
        if "/*" in code:
            code = code[: code.index("/*")]
            in_block_comment = True
        code = split_comment(code)[0].strip()
        if not code:
            continue

        # preprocessor blocks and the checks kept out of synthesis
        if code.startswith("`"):
            if re.match(r"`ifndef\s+SYNTHESIS\b", code) or (skip_depth and re.match(r"`if", code)):
                skip_depth += 1
            elif skip_depth and code.startswith("`endif"):
                skip_depth -= 1
            continue
        if skip_depth:
            continue

        # module header and port list
        if re.match(r"module\b", code):
            in_header = True
        if in_header:
            if code.endswith(");"):
                in_header = False
            continue

        # typedef bodies
        if in_braces or re.match(r"typedef\b", code):
            in_braces += code.count("{") - code.count("}")
            continue

        first = re.match(r"[A-Za-z_]\w*", code)
        if DECLARATION.match(code):
            continue
        if TYPED_DECLARATION.match(code) and first and first.group(0) not in STATEMENT_WORDS:
            continue
        if code.startswith(".") or code.startswith("#(") or code.startswith(")"):
            continue
        if SKIPPED.search(code) or re.search(r"\bbegin\s*:\s*g_", code):
            continue
        result.append((number, line))
    return result


def random_source(path, size=1 << 20):
    """Write a fixed stream of bytes for shuf --random-source."""
    path.parent.mkdir(parents=True, exist_ok=True)
    blocks = []
    for counter in range(size // 32):
        blocks.append(hashlib.sha256(f"{SEED}:{counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))
    return path


def shuffled(keys, source):
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True, text=True, check=True,
    )
    return result.stdout.split()


def read_table(path):
    if not path.is_file():
        return []
    text = "".join(line for line in path.read_text().splitlines(True) if not line.startswith("#"))
    return list(csv.DictReader(io.StringIO(text)))


def write_table(path, rows):
    # an existing table keeps its own header comments
    header = HEADER
    if path.is_file():
        header = "".join(line for line in path.read_text().splitlines(True) if line.startswith("#")) or HEADER
    path.parent.mkdir(parents=True, exist_ok=True)
    out = io.StringIO()
    writer = csv.DictWriter(out, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow({column: row.get(column, "") for column in COLUMNS})
    path.write_text(header + out.getvalue())


def selected_files(names):
    """RTL files named on the command line, as paths under rtl/, in the order unit_files gives."""
    eligible = {path.name: path for path in unit_files()}
    chosen = set()
    for name in names:
        path = Path(name)
        if path.name not in eligible:
            raise SystemExit(f"draw: {name} is not an RTL file that may be drawn from")
        chosen.add(path.name)
    return [path for path in unit_files() if path.name in chosen]


def draw(table, per_class, scratch, unit=None, files=None):
    rows = read_table(table)
    taken = {(row["file"], row["old"].strip()) for row in rows}
    names = None if files is None else {path.relative_to(REPO).as_posix() for path in files}
    wanted = {"control": per_class, "datapath": per_class}
    for row in rows:
        if names is not None:
            if row["file"].split(">")[-1].strip() in names:
                wanted[row["class"]] -= 1
        elif unit is None or row["unit"] == unit:
            wanted[row["class"]] -= 1

    candidates = {}
    for path in unit_files() if files is None else files:
        if unit is not None and unit_of(path.name) != unit:
            continue
        relative = path.relative_to(REPO).as_posix()
        for number, line in eligible_lines(path):
            candidates[f"{relative}:{number}"] = line
    order = shuffled(sorted(candidates, key=lambda key: (key.split(":")[0], int(key.split(":")[1]))),
                     random_source(scratch / "random_source"))

    next_id = max([int(row["id"][1:]) for row in rows] or [0]) + 1
    added = []
    for key in order:
        if all(count <= 0 for count in wanted.values()):
            break
        relative, number = key.split(":")
        line = candidates[key]
        if (relative, line.strip()) in taken:
            continue
        mutation = mutate(line)
        if mutation is None:
            continue
        kind = classify(split_comment(line)[0])
        if wanted[kind] <= 0:
            continue
        operator, new = mutation
        unit = unit_of(Path(relative).name)
        added.append({
            "id": f"M{next_id:02d}", "file": relative, "line": number, "unit": unit, "class": kind,
            "operator": operator, "old": line.strip(), "new": new.strip(), "test": test_of(unit),
            "status": "not run", "note": "",
        })
        taken.add((relative, line.strip()))
        wanted[kind] -= 1
        next_id += 1
    if not candidates:
        raise SystemExit(f"draw: no eligible lines for unit {unit} in {sorted(names or [])}")
    if any(count > 0 for count in wanted.values()):
        raise SystemExit(f"draw: ran out of lines, still short of {wanted}")
    write_table(table, rows + added)
    return added, len(candidates)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE, help="table to append to")
    parser.add_argument("--dry-run", action="store_true",
                        help="draw into the build folder and leave the committed table alone")
    parser.add_argument("--per-class", type=int, default=PER_CLASS)
    parser.add_argument("--unit", help="draw only from this unit's files, up to --per-class rows of it in each class")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these RTL files, up to --per-class rows of them in each class")
    parser.add_argument("--scratch", type=Path, default=SCRATCH, help="folder for the random source and the dry run")
    parser.add_argument("--list", action="store_true", help="print every eligible line and its class")
    args = parser.parse_args()

    if args.list:
        for path in unit_files():
            for number, line in eligible_lines(path):
                kind = classify(split_comment(line)[0])
                mutation = mutate(line)
                operator = mutation[0] if mutation else "-"
                print(f"{path.relative_to(REPO)}:{number}\t{kind}\t{operator}\t{line.strip()}")
        return 0

    table = args.scratch / "dry_run" / "mutants.csv" if args.dry_run else args.table
    if args.dry_run and table.exists():
        table.unlink()
    # a unit's or a file list's dry run appends to a copy of the table, so that its ids follow the committed rows
    if args.dry_run and (args.unit or args.files):
        table.parent.mkdir(parents=True, exist_ok=True)
        table.write_text(args.table.read_text())
    files = selected_files(args.files) if args.files else None
    added, pool = draw(table, args.per_class, args.scratch.resolve(), args.unit, files)
    print(f"draw: {len(added)} rows appended to {table} from {pool} eligible lines")
    for row in added:
        print(f"  {row['id']} {row['file']}:{row['line']} {row['unit']} {row['class']} {row['operator']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
