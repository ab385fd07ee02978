"""Merged report of the top-level cover points: each point, its total and the runs that hit it."""

import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from cover import POINTS  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", nargs="?", default="build/top", help="folder searched for cover.json files")
    args = parser.parse_args()

    files = sorted(Path(args.folder).glob("**/cover.json"))
    if not files:
        print(f"no cover.json under {args.folder}")
        return 1

    runs = {name: [] for name in POINTS}
    for path in files:
        run = "/".join(path.relative_to(args.folder).parts[:-1])
        for name, count in json.loads(path.read_text()).items():
            if name not in runs:
                print(f"{path}: unknown cover point {name}")
                return 1
            if count:
                runs[name].append((run, count))

    width = max(len(name) for name in POINTS)
    for name in POINTS:
        total = sum(count for _, count in runs[name])
        where = ", ".join(f"{run} ({count})" for run, count in runs[name]) or "not hit"
        print(f"{name:{width}s} {total:6d}  {where}")
    missed = [name for name in POINTS if not runs[name]]
    print(f"{len(POINTS) - len(missed)} of {len(POINTS)} cover points hit in {len(files)} runs")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
