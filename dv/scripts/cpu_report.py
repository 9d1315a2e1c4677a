#!/usr/bin/env python3
"""Wall-clock and processor seconds of a CI run.

Each step of .ci/run writes BUILD/ci-STEP.time, and each simulator run, model
build and proof writes a .time file beside its log, all as three numbers: wall,
user and system seconds. This prints every step, the whole run from the file
written when it began, and the runs that took the most processor time. A step
whose file is missing or cannot be read fails the report.
"""
import argparse
import sys
import time
from pathlib import Path


def read_time(path: Path) -> tuple[float, float] | None:
    """(wall, processor) seconds from the last line of a .time file."""
    try:
        lines = path.read_text().split("\n")
    except OSError:
        return None
    for line in reversed(lines):
        fields = line.split()
        if not fields:
            continue
        try:
            wall, user, system = (float(field) for field in fields)
        except ValueError:
            return None
        return wall, user + system
    return None


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--started", required=True, type=Path, help="file written when the run began")
    parser.add_argument("--top", type=int, default=25, help="runs to list")
    parser.add_argument("steps", nargs="+")
    args = parser.parse_args()

    status = 0
    total = 0.0
    print("step          wall s   processor s")
    for step in args.steps:
        figures = read_time(args.build / f"ci-{step}.time")
        if figures is None:
            print(f"{step:<12} no readable time in {args.build / f'ci-{step}.time'}")
            status = 1
            continue
        wall, cpu = figures
        total += cpu
        print(f"{step:<12} {wall:7.0f}   {cpu:11.0f}")
    try:
        elapsed = time.time() - args.started.stat().st_mtime
    except OSError:
        print(f"no start file {args.started}")
        return 1
    print(f"{'all steps':<12} {elapsed:7.0f}   {total:11.0f}")

    runs = []
    unread = []
    for path in args.build.rglob("*.time"):
        if path.parent == args.build:
            continue
        figures = read_time(path)
        if figures is None:
            unread.append(path)
        else:
            runs.append((figures[1], figures[0], path.parent.relative_to(args.build), path.stem))
    runs.sort(reverse=True)
    print(f"{len(runs)} runs timed, {sum(run[0] for run in runs):.0f} processor s in all; "
          f"the {min(args.top, len(runs))} largest:")
    for cpu, wall, where, kind in runs[: args.top]:
        print(f"  {cpu:7.0f} s processor {wall:7.0f} s wall  {where} ({kind})")
    for path in sorted(unread):
        print(f"  no readable time in {path.relative_to(args.build)}")
    return status


if __name__ == "__main__":
    sys.exit(main())
