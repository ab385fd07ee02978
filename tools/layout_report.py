#!/usr/bin/env python3
"""Layout figures of each unit, read from the gatesyn, laypnr and eqcheck outputs."""

import argparse
import hashlib
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")

ENDPOINT_LINE = re.compile(
    r"^(?P<pin>\S+) \((?P<cell>\S+)\)\s+(?P<required>-?\d+\.\d+)\s+(?P<actual>-?\d+\.\d+)"
    r"\s+(?P<slack>-?\d+\.\d+) \((?:MET|VIOLATED)\)$"
)
DELAY_WARNING = re.compile(
    r"^Warning: There (?:is|are) (?P<count>\d+) (?:input|output) ports? missing "
    r"set_(?:input|output)_delay\.$"
)
ENDPOINT_WARNING = re.compile(r"^Warning: There (?:is|are) (?P<count>\d+) unconstrained endpoints?\.$")
SYNTH_CELLS = re.compile(r"\[FLOW-040\] (?P<cells>\d+) cells, ")
DRC_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (?P<count>\d+)\.$")
HOLD_INSTANCE = re.compile(r"^\s*\S+\s+hold\d+\s+\(")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace")


def synthesized_cells(synth_dir):
    found = SYNTH_CELLS.findall(read_text(synth_dir / "synth.log"))
    if len(found) != 1:
        raise ReportError(f"{synth_dir / 'synth.log'}: expected one FLOW-040 line, found {len(found)}")
    return int(found[0])


def flow_metrics(log_dir):
    path = log_dir / "6_report.json"
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    figures = {}
    for key in ("finish__design__instance__count__stdcell", "finish__design__instance__area"):
        if not isinstance(metrics.get(key), (int, float)):
            raise ReportError(f"{path}: no number for {key}")
        figures[key] = metrics[key]
    return figures


def hold_buffers(netlist):
    # Count the buffers that hold repair named hold<N>, as they stand in the routed netlist.
    return sum(1 for line in read_text(netlist).splitlines() if HOLD_INSTANCE.match(line))


def router_drc(log_dir):
    path = log_dir / "5_2_route.log"
    counts = []
    for line in read_text(path).splitlines():
        if "DRT-0199" in line:
            match = DRC_LINE.search(line)
            if not match:
                raise ReportError(f"{path}: unparsed line: {line.strip()}")
            counts.append(int(match["count"]))
    if not counts:
        raise ReportError(f"{path}: no DRT-0199 line")
    return counts[-1]


def final_checks(report_dir):
    """Slack per corner and check, ports without delays and unrouted nets."""
    path = report_dir / "6_final_checks.rpt"
    slacks = {}
    ports = []
    unconstrained = 0
    unrouted = None
    section = None
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        stripped = line.strip()
        where = f"{path}:{number}"
        header = re.fullmatch(r"corner (\w+) (max|min)", stripped)
        if header:
            section = (header[1], header[2])
            if section in slacks:
                raise ReportError(f"{where}: {stripped} appears twice")
            continue
        if stripped == "port delays":
            section = "ports"
            continue
        routed = re.fullmatch(r"unrouted nets (\d+)", stripped)
        if routed:
            unrouted = int(routed[1])
            continue
        if stripped == "" or set(stripped) == {"-"}:
            continue
        if isinstance(section, tuple):
            if re.fullmatch(r"(max|min)_delay/(setup|hold) group \S+", stripped):
                continue
            if re.fullmatch(r"Required\s+Actual", stripped) or re.fullmatch(
                r"Endpoint\s+Delay\s+Delay\s+Slack", stripped
            ):
                continue
            match = ENDPOINT_LINE.match(stripped)
            if match:
                if section in slacks:
                    raise ReportError(f"{where}: two endpoints under corner {section[0]} {section[1]}")
                slacks[section] = float(match["slack"])
                continue
        elif section == "ports":
            if DELAY_WARNING.match(stripped):
                continue
            match = ENDPOINT_WARNING.match(stripped)
            if match:
                unconstrained += int(match["count"])
                continue
            if line.startswith("  ") and re.fullmatch(r"\S+", stripped):
                ports.append(stripped)
                continue
        raise ReportError(f"{where}: unparsed line: {stripped}")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slacks:
                raise ReportError(f"{path}: no {delay} slack at corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no count of unrouted nets")
    return slacks, ports, unconstrained, unrouted


def equivalence(unit_dir, unit, netlist):
    """Verdict of the routed netlist, refused if it was run on another netlist."""
    equiv_dir = unit_dir / "equiv"
    compared = equiv_dir / f"{unit}.v"
    if not compared.is_file():
        raise ReportError(f"{compared} is missing, run make pnr-equiv")
    digest = [hashlib.sha256(path.read_bytes()).hexdigest() for path in (compared, netlist)]
    if digest[0] != digest[1]:
        raise ReportError(f"{compared} is not the routed netlist, run make pnr-equiv again")
    path = equiv_dir / "eq" / "report.json"
    try:
        report = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    verdict = report.get("verdict")
    code = report.get("exit_code")
    if not isinstance(verdict, str) or not isinstance(code, int):
        raise ReportError(f"{path}: no verdict or exit code")
    if path.stat().st_mtime < compared.stat().st_mtime:
        raise ReportError(f"{path} is older than the netlist it should check")
    return verdict.lower().replace("_", " "), code == 0 and verdict == "EQUIVALENT"


def unit_row(build, unit):
    unit_dir = build / "pnr" / unit
    log_dir = unit_dir / "logs" / PLATFORM / unit / "base"
    report_dir = unit_dir / "reports" / PLATFORM / unit / "base"
    netlist = unit_dir / "results" / PLATFORM / unit / "base" / "6_final.v"
    if not unit_dir.is_dir():
        raise ReportError(f"{unit_dir} is missing, the unit was not laid out")

    metrics = flow_metrics(log_dir)
    slacks, ports, unconstrained, unrouted = final_checks(report_dir)
    verdict, equal = equivalence(unit_dir, unit, netlist)
    row = {
        "unit": unit,
        "synthesized": synthesized_cells(build / "synth" / unit),
        "routed": int(metrics["finish__design__instance__count__stdcell"]),
        "hold": hold_buffers(netlist),
        "area": metrics["finish__design__instance__area"],
        "drc": router_drc(log_dir),
        "unrouted": unrouted,
        "ports": ports,
        "unconstrained": unconstrained,
        "equivalence": verdict,
    }
    for corner in CORNERS:
        row[f"setup {corner}"] = slacks[(corner, "max")]
        row[f"hold {corner}"] = slacks[(corner, "min")]

    misses = []
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if row["drc"]:
        misses.append(f"{row['drc']} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if row[f"{check} {corner}"] < 0:
                misses.append(f"{check} at {corner}")
    if ports:
        misses.append("no delay on " + " ".join(ports))
    if unconstrained:
        misses.append(f"{unconstrained} unconstrained endpoints")
    if not equal:
        misses.append("not proved equal")
    row["misses"] = misses
    return row


COLUMNS = [
    ("Unit", lambda row: row["unit"]),
    ("Synthesized cells", lambda row: f"{row['synthesized']:,}"),
    ("Routed cells", lambda row: f"{row['routed']:,}"),
    ("Hold buffers", lambda row: f"{row['hold']:,}"),
    ("Area um²", lambda row: f"{row['area']:,.1f}"),
    ("Setup WC", lambda row: f"{row['setup WC']:+.1f}"),
    ("Setup BC", lambda row: f"{row['setup BC']:+.1f}"),
    ("Hold WC", lambda row: f"{row['hold WC']:+.1f}"),
    ("Hold BC", lambda row: f"{row['hold BC']:+.1f}"),
    ("DRC", lambda row: str(row["drc"])),
    ("Routed netlist", lambda row: row["equivalence"]),
]


def print_table(rows, rst):
    cells = [[name for name, _ in COLUMNS]] + [[value(row) for _, value in COLUMNS] for row in rows]
    widths = [max(len(line[column]) for line in cells) for column in range(len(COLUMNS))]
    rule = "  ".join("=" * width for width in widths)

    def format_line(line):
        return "  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip()

    if rst:
        print(rule)
    print(format_line(cells[0]))
    print(rule if rst else "  ".join("-" * width for width in widths))
    for line in cells[1:]:
        print(format_line(line))
    if rst:
        print(rule)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", required=True, help="units that must have been laid out, such as ecn or kl_ecn")
    parser.add_argument("--build", type=Path, default=Path("build"), help="build folder")
    parser.add_argument("--rst", action="store_true", help="print the table for an .rst file")
    args = parser.parse_args()

    rows = []
    errors = []
    for name in args.units:
        unit = name if name.startswith("kl_") else f"kl_{name}"
        try:
            rows.append(unit_row(args.build, unit))
        except ReportError as error:
            errors.append(f"{unit}: {error}")

    if rows:
        print_table(rows, args.rst)
    for row in rows:
        if row["misses"]:
            print(f"{row['unit']} misses: {', '.join(row['misses'])}")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)

    # Exit 1 where a figure could not be read, 2 where every figure was read but some miss the target.
    if errors:
        return 1
    if any(row["misses"] for row in rows):
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
