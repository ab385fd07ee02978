#!/usr/bin/env python3
"""Merge the cover-point counts that the top-level runs write, print them, and fail on a point never hit."""

import argparse
import json
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", type=Path, help="folder searched for cover.json files")
    parser.add_argument("--newer", type=Path, help="only files newer than this one")
    parser.add_argument("--out", type=Path, help="write the merged counts here as JSON")
    args = parser.parse_args()

    since = args.newer.stat().st_mtime if args.newer else 0.0
    files = sorted(path for path in args.root.rglob("cover.json") if path.stat().st_mtime >= since)
    if not files:
        print(f"cover points: no cover.json under {args.root}")
        return 1

    totals, runs = {}, {}
    for path in files:
        run = str(path.parent.relative_to(args.root))
        try:
            counts = json.loads(path.read_text())
        except (OSError, json.JSONDecodeError) as err:
            print(f"cover points: cannot read {path}: {err}")
            return 1
        if not isinstance(counts, dict) or not counts:
            print(f"cover points: {path} holds no counts")
            return 1
        for name, count in counts.items():
            if not isinstance(count, int) or count < 0:
                print(f"cover points: {path}: bad count for {name!r}: {count!r}")
                return 1
            totals[name] = totals.get(name, 0) + count
            if count:
                runs.setdefault(name, []).append(run)

    width = max(len(name) for name in totals)
    for name in sorted(totals):
        hit_by = ", ".join(sorted(set(runs.get(name, [])))) or "-"
        print(f"{name:<{width}}  {totals[name]:>6}  {hit_by}")
    missed = sorted(name for name, count in totals.items() if count == 0)
    print(f"cover points: {len(totals) - len(missed)} hit, {len(missed)} missed, from {len(files)} runs")
    if args.out:
        args.out.write_text(json.dumps({"totals": totals, "runs": runs}, indent=1, sort_keys=True) + "\n")
    if missed:
        print("cover points missed: " + ", ".join(missed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
