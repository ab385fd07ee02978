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


CHECKS = {("max", False): "setup", ("min", False): "hold", ("max", True): "recovery", ("min", True): "removal"}


def final_checks(report_dir):
    """Slack per corner and check, clock latency, ports without delays and unrouted nets."""
    path = report_dir / "6_final_checks.rpt"
    slacks = {}
    sections = set()
    groups_read = set()
    group = None
    latency = {}
    async_pins = None
    async_checks = None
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
            group = None
            groups_read = set()
            if section in sections:
                raise ReportError(f"{where}: {stripped} appears twice")
            sections.add(section)
            continue
        if stripped == "port delays":
            section = "ports"
            continue
        counted = re.fullmatch(r"asynchronous pins (\d+)", stripped)
        if counted:
            async_pins = int(counted[1])
            continue
        enabled = re.fullmatch(r"recovery and removal checks (0|1)", stripped)
        if enabled:
            async_checks = enabled[1] == "1"
            continue
        arrival = re.fullmatch(r"clock latency (\w+) (\d+\.\d+) (\d+\.\d+)", stripped)
        if arrival:
            if arrival[1] in latency:
                raise ReportError(f"{where}: {stripped} appears twice")
            latency[arrival[1]] = (float(arrival[2]), float(arrival[3]))
            continue
        routed = re.fullmatch(r"unrouted nets (\d+)", stripped)
        if routed:
            unrouted = int(routed[1])
            continue
        if stripped == "" or set(stripped) == {"-"}:
            continue
        if isinstance(section, tuple):
            named = re.fullmatch(r"(max|min)_delay/(setup|hold) group (\S+)", stripped)
            if named:
                group = named[3]
                if group in groups_read:
                    raise ReportError(f"{where}: group {group} appears twice under corner {section[0]} {section[1]}")
                continue
            if re.fullmatch(r"Required\s+Actual", stripped) or re.fullmatch(
                r"Endpoint\s+Delay\s+Delay\s+Slack", stripped
            ):
                continue
            match = ENDPOINT_LINE.match(stripped)
            if match:
                # one endpoint per path group, the worst of them counts
                if group is None or group in groups_read:
                    raise ReportError(f"{where}: endpoint outside a group or second in its group")
                groups_read.add(group)
                check = CHECKS[(section[1], group == "asynchronous")]
                key = (section[0], check)
                slack = float(match["slack"])
                slacks[key] = min(slack, slacks.get(key, slack))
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
    if async_pins is None or async_checks is None:
        raise ReportError(f"{path}: no count of asynchronous pins or no state of their checks")
    if async_pins and not async_checks:
        raise ReportError(f"{path}: recovery and removal checks were off")
    for corner in CORNERS:
        for check in ("setup", "hold") + (("recovery", "removal") if async_pins else ()):
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
        if corner not in latency:
            raise ReportError(f"{path}: no clock latency at corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no count of unrouted nets")
    return slacks, latency, async_pins, ports, unconstrained, unrouted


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
    words = {"EQUIVALENT": "equivalent", "NOT_EQUIVALENT": "different", "INCONCLUSIVE": "no answer"}
    return words.get(verdict, verdict.lower()), code == 0 and verdict == "EQUIVALENT"


def list_files(paths):
    """The files behind each input, with file lists (.f) opened, in order."""
    files = []
    for name in paths:
        path = Path(name)
        if path.suffix != ".f":
            files.append(path)
            continue
        words = []
        for line in read_text(path).splitlines():
            words += re.sub(r"(//|#).*", "", line).split()
        nested = iter(words)
        for word in nested:
            if word in ("-f", "-F"):
                files += list_files([next(nested)])
            elif not word.startswith("+"):
                files.append(Path(word))
    return files


UNIT_BLOCK = re.compile(r"^ifeq \(\$\(DESIGN_NAME\),(?P<unit>\w+)\)$")


def settings_text(text, unit):
    """A make file's lines that can act on this unit: no comments, no other unit's block."""
    kept = []
    other = False
    for line in text.splitlines():
        stripped = line.strip()
        match = UNIT_BLOCK.match(stripped)
        if match:
            other = match["unit"] != unit
        if not other and stripped and not stripped.startswith("#"):
            kept.append(stripped)
        if stripped == "endif":
            other = False
    return "\n".join(kept)


def fingerprint(paths, unit):
    digests = {}
    for path in list_files(paths):
        text = read_text(path)
        if path.suffix == ".mk":
            text = settings_text(text, unit)
        digests[str(path)] = hashlib.sha256(text.encode()).hexdigest()
    return digests


def layout_inputs(unit_dir, unit):
    """Refuse a layout whose RTL, constraints or settings differ from the tree's."""
    path = unit_dir / "inputs.json"
    try:
        recorded = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    # A layout hook counts only where the unit's settings name it.
    settings = " ".join(
        settings_text(read_text(Path(name)), unit) for name in recorded if name.endswith(".mk")
    )
    relevant = {
        name: digest
        for name, digest in recorded.items()
        if not name.endswith(".tcl") or Path(name).name in settings
    }
    changed = [name for name, digest in relevant.items() if fingerprint([name], unit).get(name) != digest]
    if changed:
        raise ReportError(f"laid out from other inputs than the tree's: {' '.join(changed)}")


def unit_row(build, unit):
    """Every figure of one unit; a figure that cannot be read is None, with its error kept."""
    unit_dir = build / "pnr" / unit
    log_dir = unit_dir / "logs" / PLATFORM / unit / "base"
    report_dir = unit_dir / "reports" / PLATFORM / unit / "base"
    results_dir = unit_dir / "results" / PLATFORM / unit / "base"
    netlist = results_dir / "6_final.v"
    row = {"unit": unit, "errors": [], "misses": []}
    if not unit_dir.is_dir():
        row["errors"].append(f"{unit_dir} is missing, the unit was not laid out")
        return row

    def figure(names, read):
        try:
            values = read()
        except ReportError as error:
            row["errors"].append(str(error))
            values = None
        if len(names) == 1:
            values = (values,)
        elif values is None:
            values = (None,) * len(names)
        row.update(zip(names, values))

    figure(["inputs"], lambda: layout_inputs(unit_dir, unit))
    figure(["synthesized"], lambda: synthesized_cells(build / "synth" / unit))
    figure(["metrics"], lambda: flow_metrics(log_dir))
    figure(["hold"], lambda: hold_buffers(netlist))
    figure(["drc"], lambda: router_drc(log_dir))
    figure(["checks"], lambda: final_checks(report_dir))
    figure(["equivalence", "equal"], lambda: equivalence(unit_dir, unit, netlist))

    row.pop("inputs")
    metrics = row.pop("metrics")
    row["routed"] = metrics and int(metrics["finish__design__instance__count__stdcell"])
    row["area"] = metrics and metrics["finish__design__instance__area"]
    checks = row.pop("checks")
    slacks, latency, async_pins, ports, unconstrained, unrouted = checks or ({}, {}, None, None, None, None)
    row["asynchronous pins"] = async_pins
    for corner in CORNERS:
        row[f"latency {corner}"] = latency.get(corner)
        for check in ("setup", "hold", "recovery", "removal"):
            row[f"{check} {corner}"] = slacks.get((corner, check))

    misses = row["misses"]
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if row["drc"]:
        misses.append(f"{row['drc']} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold", "recovery", "removal"):
            slack = row[f"{check} {corner}"]
            if slack is not None and slack < 0:
                misses.append(f"{check} at {corner}")
    if ports:
        misses.append("no delay on " + " ".join(ports))
    if unconstrained:
        misses.append(f"{unconstrained} unconstrained endpoints")
    if row["equal"] is False:
        misses.append("not proved equal")
    return row


def shown(text_of):
    def cell(row, key):
        # a unit without asynchronous pins has no recovery or removal check
        if row.get(key) is None and key.startswith(("recovery", "removal")) and row.get("asynchronous pins") == 0:
            return "none"
        return "missing" if row.get(key) is None else text_of(row[key])

    return cell


COUNT = shown(lambda value: f"{value:,}")
SLACK = shown(lambda value: f"{value:+.1f}")
LATENCY = shown(lambda value: f"{value[0]:.1f} to {value[1]:.1f}")
COLUMNS = [
    ("Unit", "unit", lambda row, key: row[key]),
    ("Synthesized cells", "synthesized", COUNT),
    ("Routed cells", "routed", COUNT),
    ("Hold buffers", "hold", COUNT),
    ("Area um²", "area", shown(lambda value: f"{value:,.1f}")),
    ("Latency WC", "latency WC", LATENCY),
    ("Latency BC", "latency BC", LATENCY),
    ("Setup WC", "setup WC", SLACK),
    ("Setup BC", "setup BC", SLACK),
    ("Hold WC", "hold WC", SLACK),
    ("Hold BC", "hold BC", SLACK),
    ("Recovery WC", "recovery WC", SLACK),
    ("Recovery BC", "recovery BC", SLACK),
    ("Removal WC", "removal WC", SLACK),
    ("Removal BC", "removal BC", SLACK),
    ("DRC", "drc", COUNT),
    ("Routed netlist", "equivalence", shown(str)),
]


def print_table(rows, rst):
    cells = [[name for name, _, _ in COLUMNS]]
    for row in rows:
        cells.append([text(row, key) for _, key, text in COLUMNS])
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
    parser.add_argument("--units", nargs="+", help="units that must have been laid out, such as ecn or kl_ecn")
    parser.add_argument("--record", type=Path, help="write the digests of --inputs to this file and stop")
    parser.add_argument("--inputs", nargs="+", help="RTL, file lists, constraints and settings of a layout")
    parser.add_argument("--unit", help="with --record: the unit laid out, such as kl_ecn")
    parser.add_argument("--build", type=Path, default=Path("build"), help="build folder")
    parser.add_argument("--rst", action="store_true", help="print the table for an .rst file")
    args = parser.parse_args()

    if args.record:
        if not args.inputs or not args.unit:
            parser.error("--record needs --inputs and --unit")
        try:
            digests = fingerprint(args.inputs, args.unit)
        except ReportError as error:
            print(f"error: {error}", file=sys.stderr)
            return 1
        args.record.write_text(json.dumps(digests, indent=1) + "\n")
        return 0
    if not args.units:
        parser.error("--units is required")

    rows = []
    for name in args.units:
        unit = name if name.startswith("kl_") else f"kl_{name}"
        rows.append(unit_row(args.build, unit))

    print_table(rows, args.rst)
    for row in rows:
        if row["misses"]:
            print(f"{row['unit']} misses: {', '.join(row['misses'])}")
    for row in rows:
        for error in row["errors"]:
            print(f"error: {row['unit']}: {error}", file=sys.stderr)

    # Exit 1 where a figure could not be read, 2 where every figure was read but some miss the target.
    if any(row["errors"] for row in rows):
        return 1
    if any(row["misses"] for row in rows):
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
