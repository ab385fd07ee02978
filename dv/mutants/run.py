#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test that must catch it."""

import argparse
import concurrent.futures
import csv
import io
import json
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.csv"
OUT = REPO / "build" / "mutants"
MAX_WAIVED = 2
# A mutant's tests get a watchdog of twice their simulated time on the clean RTL, plus 20 us
WATCHDOG_FACTOR = 2
WATCHDOG_EXTRA_NS = 20_000
# time limits of an equivalence proof run again, per partition and in all
EQUIV_TIMEOUT = 600
EQUIV_LIMIT = 5400
ALLOWED_SURVIVORS = ("equivalent", "waived")


def read_table(path):
    lines = path.read_text().splitlines(True)
    header = [line for line in lines if line.startswith("#")]
    body = "".join(line for line in lines if not line.startswith("#"))
    reader = csv.DictReader(io.StringIO(body))
    return header, reader.fieldnames, list(reader)


def write_table(path, header, columns, rows):
    out = io.StringIO()
    writer = csv.DictWriter(out, fieldnames=columns, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
    path.write_text("".join(header) + out.getvalue())


def row_file(row):
    """The file that holds the row's line now.

    A split module moves lines to a new file. The file column then keeps the file
    the line was drawn from and names the new one after it, as in
    ``rtl/kl_jobq.sv>rtl/kl_jobq_ring.sv``.
    """
    return row["file"].split(">")[-1].strip()


def locate(row, lines):
    """Index of the row's line in lines and a note, or None when the line is gone."""
    number = int(row["line"])
    old = row["old"].strip()
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number - 1, ""
    matches = [index for index, line in enumerate(lines) if line.strip() == old]
    if len(matches) == 1:
        return matches[0], f"moved to line {matches[0] + 1}"
    return None, "line gone" if not matches else "line gone (text is ambiguous)"


def find_line(row, rtl_copy):
    """The file in rtl_copy that holds the row's line, its index and a note.

    When the named file no longer holds the line, the other files of the same
    unit (the same name with a suffix) are searched, so that a row still runs
    after a split before its file column is brought up to date.
    """
    named = rtl_copy / Path(row_file(row)).relative_to("rtl")
    if named.is_file():
        index, note = locate(row, named.read_text().splitlines(True))
        if index is not None:
            return named, index, note
    else:
        note = "line gone (file is gone)"
    old = row["old"].strip()
    found = []
    for path in sorted(rtl_copy.glob(named.stem + "_*.sv")):
        lines = path.read_text().splitlines(True)
        found += [(path, index) for index, line in enumerate(lines) if line.strip() == old]
    if len(found) == 1:
        path, index = found[0]
        return path, index, f"moved to {path.relative_to(rtl_copy.parent)}:{index + 1}"
    return None, None, note


def prepare(row, work, rtl_source):
    """Copy the RTL to work/rtl and apply the row's change there."""
    if work.exists():
        shutil.rmtree(work)
    rtl_copy = work / "rtl"
    shutil.copytree(rtl_source, rtl_copy)
    if row is None:
        return rtl_copy, None, ""
    target, index, note = find_line(row, rtl_copy)
    if target is None:
        return rtl_copy, None, note
    lines = target.read_text().splitlines(True)
    line = lines[index]
    indent = line[: len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[index] = indent + row["new"].strip() + ending
    target.write_text("".join(lines))
    (work / "mutant.diff").write_text(f"{target.relative_to(work)}:{index + 1}\n- {line.strip()}\n+ {row['new'].strip()}\n")
    return rtl_copy, target, note


def junit_failures(path):
    if not path.is_file():
        return []
    root = ET.parse(path).getroot()
    failures = []
    for case in root.iter("testcase"):
        for problem in case.findall("failure") + case.findall("error"):
            failures.append((problem.tag, problem.get("message") or ""))
    return failures


def stop_tree(pid):
    """Kill a process and every process below it, by id.

    The harness starts each simulator in a session of its own, so a process
    group kill of the test would leave the simulator running.
    """
    children = {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    tree, pending = [], [pid]
    while pending:
        current = pending.pop()
        tree.append(current)
        pending += children.get(current, [])
    for member in reversed(tree):
        try:
            os.kill(member, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run_test(test, rtl_copy, work, timeout_s, testcase="", watchdog=None):
    """Run one pytest node against rtl_copy and return (outcome, detail, seconds, CPU seconds)."""
    report = work / "runs.json"
    junit = work / "junit.xml"
    env = dict(os.environ)
    env.update({
        "KL_MUTANT_RTL": str(rtl_copy),
        "KL_MUTANT_BUILD": str(work / "build"),
        "KL_MUTANT_REPORT": str(report),
        "KL_BUILD_DIR": str(work / "build"),
        "PYTHONPATH": os.pathsep.join([str(HERE), str(REPO / "tools")] + [env.get("PYTHONPATH", "")]),
    })
    env.pop("KL_MUTANT_TESTCASE", None)
    if testcase:
        env["KL_MUTANT_TESTCASE"] = testcase
    env.pop("KL_MUTANT_WATCHDOG", None)
    if watchdog:
        env["KL_MUTANT_WATCHDOG"] = json.dumps(watchdog)
    cmd = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "mutant_remap", "-m", "not slow",
           "-o", f"cache_dir={work / '.pytest_cache'}", f"--junitxml={junit}", test]
    started = time.monotonic()
    with open(work / "pytest.log", "w") as log:
        proc = subprocess.Popen(cmd, cwd=REPO, env=env, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
        code, cpu, expired = wait_cpu(proc, timeout_s)
    seconds = time.monotonic() - started
    if expired:
        return "time-out", f"no verdict after {timeout_s} s", seconds, cpu
    records = json.loads(report.read_text()) if report.is_file() else []
    return (*judge(code, records, junit_failures(junit)), seconds, cpu)


def wait_cpu(proc, timeout_s):
    """Wait for proc and return its exit code, the CPU seconds of its process tree and whether it timed out.

    The rusage of wait4 counts the process and every descendant it waited for,
    which includes the simulator.
    """
    expired = threading.Event()

    def expire():
        expired.set()
        stop_tree(proc.pid)

    timer = threading.Timer(timeout_s, expire)
    timer.start()
    try:
        _, status, usage = os.wait4(proc.pid, 0)
    finally:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    return proc.returncode, usage.ru_utime + usage.ru_stime, expired.is_set()


def judge(code, records, failures):
    if code == 5:
        return "error", "the test node selected no test"
    if not records:
        if code == 0:
            return "error", "the test ran no simulation"
        return "error", "the test failed before any simulation: " + "; ".join(m for _, m in failures)[:300]
    # a known issue fails on the clean RTL too, so it can neither pass a baseline nor kill a mutant
    relevant = [record for record in records if not record.get("known_issue")]
    unfinished = [record for record in relevant if record.get("outcome") is None]
    if unfinished:
        return "error", "the simulation was cut short"
    failing = [record for record in relevant if record["outcome"] != "passed"]
    if not failing:
        if code == 0:
            return "passed", f"{len(relevant)} simulation(s) passed"
        if failures and all(tag == "failure" and "AssertionError" in message for tag, message in failures):
            return "failed", "a check after the simulation failed: " + failures[0][1][:200]
        return "error", "pytest failed outside the simulation: " + "; ".join(m for _, m in failures)[:300]
    last = failing[0]
    outcome = last["outcome"]
    message = last.get("message", "").splitlines()
    first = message[0] if message else ""
    if outcome == "failed":
        return "failed", message[1].strip() if len(message) > 1 else first
    if outcome == "assertion":
        fired = [line for line in message if str(REPO) in line and "(log " not in line]
        return "failed", "an RTL check fired: " + (fired[0] if fired else first)
    if outcome == "build error" or last.get("build_check") == "error":
        return "build error", first
    return outcome, first


def verdict(outcome):
    """Status of a mutant from the outcome of its test."""
    return {"failed": "killed", "passed": "survived"}.get(outcome, outcome)


def run_row(row, rtl_source, out, timeout_s, watchdog=None):
    work = out / row["id"]
    rtl_copy, target, note = prepare(row, work, rtl_source)
    if target is None:
        return row["id"], "line gone", note, 0.0, 0.0
    outcome, detail, seconds, cpu = run_test(row["test"], rtl_copy, work, timeout_s, row.get("testcase", ""),
                                             watchdog)
    records = json.loads((work / "runs.json").read_text()) if (work / "runs.json").is_file() else []
    if records and not any(str(target) in record["files"] for record in records):
        return row["id"], "error", f"the test never compiled {target.relative_to(work)}", seconds, cpu
    detail = f"{note}; {detail}" if note else detail
    if outcome == "failed" and watchdog and watchdog_fired(records):
        detail = f"the watchdog fired ({detail})"
    return row["id"], verdict(outcome), detail, seconds, cpu


def sim_times(work):
    """Simulated time in ns of each cocotb test that passed in the run whose records are in work."""
    records = json.loads((work / "runs.json").read_text()) if (work / "runs.json").is_file() else []
    times = {}
    for record in records:
        for results in Path(record["build_dir"]).glob("*/results.xml"):
            for case in ET.parse(results).getroot().iter("testcase"):
                if case.find("failure") is not None or case.find("error") is not None:
                    continue
                properties = {item.get("name"): item.get("value") for item in case.iter("property")}
                if properties.get("sim_time_unit") != "ns" or "sim_time_stop" not in properties:
                    continue
                spent = float(properties["sim_time_stop"]) - float(properties.get("sim_time_start", 0))
                times[case.get("name")] = max(times.get(case.get("name"), 0.0), spent)
    return times


def watchdog_limits(times):
    return {name: int(WATCHDOG_FACTOR * spent + WATCHDOG_EXTRA_NS) for name, spent in times.items()}


def watchdog_fired(records):
    return any("SimTimeoutError" in record.get("message", "") or "timed out" in record.get("message", "").lower()
               for record in records)


RECORD_LOCK = threading.Lock()


def check_proved(row, rtl_source, out, digests, record=False):
    """A row proved equivalent or waived is not simulated, but its line must still be there.

    An equivalent row keeps its result while the digest of the files its proof
    read matches the recorded one. Otherwise the proof runs again and must hold.
    """
    import equiv

    work = out / row["id"]
    _, target, note = prepare(row, work, rtl_source)
    if target is None:
        return row["id"], "line gone", note, 0.0, 0.0
    place = note or "line in place"
    if row["status"] != "equivalent":
        return row["id"], row["status"], f"not simulated, {place}", 0.0, 0.0
    try:
        digest, files = equiv.proof_digest(row, rtl_source, work / "digest")
    except RuntimeError as err:
        return row["id"], "error", f"no proof digest: {err}", 0.0, 0.0
    recorded = digests.get(row["id"])
    if recorded is None:
        return row["id"], "no digest", "no proof digest is recorded (equiv.py --record)", 0.0, 0.0
    if recorded["digest"] == digest:
        return row["id"], "equivalent", f"not simulated, {place}, proof digest matches", 0.0, 0.0
    started = time.monotonic()
    proved, message = equiv.prove(row, out, rtl_source, EQUIV_TIMEOUT, EQUIV_LIMIT)
    seconds = time.monotonic() - started
    cpu = equiv.LAST_CPU.get(row["id"], 0.0)
    if not proved:
        return row["id"], "not proved", f"its files changed and the proof failed: {message}", seconds, cpu
    if record:
        with RECORD_LOCK:
            equiv.record_digest(row["id"], digest, files)
        return row["id"], "equivalent", f"its files changed, proved again and recorded: {message}", seconds, cpu
    return row["id"], "equivalent", f"its files changed and it was proved again, digest not recorded: {message}", \
        seconds, cpu


def test_key(row):
    return row["test"], row.get("testcase", "")


def run_baseline(key, rtl_source, out, timeout_s):
    test, testcase = key
    name = test.replace("/", "_").replace("::", "__") + (f"__{testcase}" if testcase else "")
    work = out / "baseline" / name
    rtl_copy, _, _ = prepare(None, work, rtl_source)
    outcome, detail, seconds, cpu = run_test(test, rtl_copy, work, timeout_s, testcase)
    return key, outcome, detail, seconds, cpu, sim_times(work)


def describe(key):
    test, testcase = key
    return f"{test} ({testcase})" if testcase else test


def snapshot_rtl(out):
    out.mkdir(parents=True, exist_ok=True)
    snapshot = out / "rtl_snapshot"
    if snapshot.exists():
        shutil.rmtree(snapshot)
    shutil.copytree(REPO / "rtl", snapshot)
    return snapshot


def baseline_only(keys, args):
    snapshot = snapshot_rtl(args.out)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_baseline, key, snapshot, args.out, args.timeout) for key in keys]
        for job in concurrent.futures.as_completed(jobs):
            key, outcome, detail, seconds, cpu, _ = job.result()
            print(f"baseline {describe(key)}: {outcome} ({seconds:.0f} s, CPU {cpu:.0f} s) {detail}", flush=True)
            failed += outcome != "passed"
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--ci", action="store_true",
                        help="run every row and fail on a survivor, a build error, an error or a time-out")
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", "-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", type=Path, default=OUT)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one test in seconds")
    parser.add_argument("--no-baseline", action="store_true", help="skip the run of each test on the clean RTL")
    parser.add_argument("--no-watchdog", action="store_true",
                        help="keep the tests' own time-outs instead of sizing them from the clean run")
    parser.add_argument("--baseline-only", nargs="*", metavar="TEST",
                        help="only run the tests on the clean RTL (those of the selected rows, or these)")
    parser.add_argument("--record", action="store_true",
                        help="write killed or survived into the status column of the table")
    args = parser.parse_args()
    args.out = args.out.resolve()

    if args.baseline_only:
        return baseline_only([(test, "") for test in args.baseline_only], args)
    if not args.table.is_file():
        print(f"mutants: no table at {args.table}")
        return 1
    header, columns, rows = read_table(args.table)
    waived = [row for row in rows if row["status"] == "waived"]
    problems = []
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows are waived, at most {MAX_WAIVED} may be")
    for row in rows:
        if row["status"] in ALLOWED_SURVIVORS and not row["note"].strip():
            problems.append(f"{row['id']} is {row['status']} without a reason in the note column")

    selected = rows
    if args.units:
        selected = [row for row in selected if row["unit"] in args.units]
    if args.ids:
        selected = [row for row in selected if row["id"] in args.ids]
    if args.baseline_only is not None:
        return baseline_only(sorted({test_key(row) for row in selected}), args)
    if not selected:
        print("mutants: no rows selected")
        return 1 if args.ci else 0

    snapshot = snapshot_rtl(args.out)
    proved = [row for row in selected if row["status"] in ALLOWED_SURVIVORS]
    simulated = [row for row in selected if row["status"] not in ALLOWED_SURVIVORS]
    results = {}
    baseline_cpu = 0.0
    import equiv

    digests = equiv.read_digests()
    keys = sorted({test_key(row) for row in simulated})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # proofs that must run again take longest, so they go first
        checks = [pool.submit(check_proved, row, snapshot, args.out, digests, args.record) for row in proved]
        # the rows of a test start as soon as that test has passed on the clean RTL
        if args.no_baseline:
            jobs = [pool.submit(run_row, row, snapshot, args.out, args.timeout) for row in simulated]
        else:
            jobs = []
            baselines = [pool.submit(run_baseline, key, snapshot, args.out, args.timeout) for key in keys]
            for job in concurrent.futures.as_completed(baselines):
                key, outcome, detail, seconds, cpu, times = job.result()
                baseline_cpu += cpu
                print(f"baseline {describe(key)}: {outcome} ({seconds:.0f} s, CPU {cpu:.0f} s) {detail}", flush=True)
                rows_of_test = [row for row in simulated if test_key(row) == key]
                if outcome == "passed":
                    watchdog = None if args.no_watchdog else watchdog_limits(times)
                    jobs += [pool.submit(run_row, row, snapshot, args.out, args.timeout, watchdog)
                             for row in rows_of_test]
                    continue
                for row in rows_of_test:
                    results[row["id"]] = ("not run", f"the test does not pass on the clean RTL ({outcome}: {detail})",
                                          0.0, 0.0)
        for job in concurrent.futures.as_completed(checks + jobs):
            ident, status, detail, seconds, cpu = job.result()
            results[ident] = (status, detail, seconds, cpu)
            print(f"{ident}: {status} ({seconds:.0f} s, CPU {cpu:.0f} s) {detail}", flush=True)

    report = io.StringIO()
    writer = csv.writer(report, lineterminator="\n")
    writer.writerow(["id", "unit", "class", "test", "testcase", "status", "seconds", "cpu_seconds", "detail"])
    for row in selected:
        status, detail, seconds, cpu = results[row["id"]]
        writer.writerow([row["id"], row["unit"], row["class"], row["test"], row.get("testcase", ""), status,
                         f"{seconds:.0f}", f"{cpu:.0f}", detail])
        if args.record and status in ("killed", "survived") and row["status"] not in ALLOWED_SURVIVORS:
            row["status"] = status
        if status in ("killed",) + ALLOWED_SURVIVORS:
            continue
        problems.append(f"{row['id']} ({row['unit']}, {row_file(row)}:{row['line']}): {status}: {detail}")
    (args.out / "results.csv").write_text(report.getvalue())
    if args.record:
        write_table(args.table, header, columns, rows)

    rows_cpu = sum(cpu for _, _, _, cpu in results.values())
    print(f"mutants: CPU {(baseline_cpu + rows_cpu) / 60:.1f} min, {baseline_cpu / 60:.1f} of it on the clean RTL")
    counts = {"killed": 0, "equivalent": 0, "waived": 0, "survived": 0}
    for status, _, _, _ in results.values():
        counts[status] = counts.get(status, 0) + 1
    if not counts["waived"]:
        del counts["waived"]
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in counts.items()))
    for problem in problems:
        print(f"mutants: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
