"""Merged report of the top-level cover points of one run: each point, its total and the runs that hit it."""

import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from cover import POINTS  # noqa: E402


def read_counts(path):
    try:
        counts = json.loads(path.read_text())
    except (OSError, UnicodeDecodeError, ValueError) as err:
        raise ValueError(f"{path}: unreadable ({err})") from err
    if not isinstance(counts, dict):
        raise ValueError(f"{path}: not a table of cover points")
    for name, count in counts.items():
        if name not in POINTS:
            raise ValueError(f"{path}: unknown cover point {name}")
        if type(count) is not int or count < 0:
            raise ValueError(f"{path}: count of {name} is {count!r}")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", nargs="?", default="build/top", help="folder of the top-level runs")
    parser.add_argument("--since", type=Path, required=True,
                        help="file touched when the run started; runs older than it are left out")
    args = parser.parse_args()
    folder = Path(args.folder)

    if not args.since.is_file():
        print(f"no start stamp at {args.since}")
        return 1
    start = args.since.stat().st_mtime_ns

    # A run is found by its sim.log, which is written from its first command, so a run that
    # died before writing cover.json is reported rather than skipped.
    runs, stale = [], 0
    for log in sorted(folder.glob("**/sim.log")):
        if log.stat().st_mtime_ns > start:
            runs.append(log.parent)
        elif (log.parent / "cover.json").is_file():
            stale += 1
    if not runs:
        print(f"no top-level run under {folder} is newer than {args.since}")
        return 1

    hits = {name: [] for name in POINTS}
    problems = []
    for run in runs:
        path = run / "cover.json"
        name = run.relative_to(folder).as_posix()
        if not path.is_file() or path.stat().st_mtime_ns <= start:
            problems.append(f"{path}: not written by this run")
            continue
        try:
            counts = read_counts(path)
        except ValueError as err:
            problems.append(str(err))
            continue
        for point, count in counts.items():
            if count:
                hits[point].append((name, count))
    if stale:
        print(f"{stale} cover files of earlier runs under {folder} left out")
    if problems:
        print("\n".join(problems))
        return 1

    width = max(len(name) for name in POINTS)
    for name in POINTS:
        total = sum(count for _, count in hits[name])
        where = ", ".join(f"{run} ({count})" for run, count in hits[name]) or "not hit"
        print(f"{name:{width}s} {total:6d}  {where}")
    missed = [name for name in POINTS if not hits[name]]
    print(f"{len(POINTS) - len(missed)} of {len(POINTS)} cover points hit in {len(runs)} runs")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
