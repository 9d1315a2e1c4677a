#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MAX_WAIVERS = 2
COPY_SKIP = {".git", "build", "__pycache__"}


def read_table(path: Path) -> list[dict[str, str]]:
    rows = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(rows))


def read_joined(path: Path) -> set[str]:
    units = set()
    for raw in path.read_text().splitlines():
        words = raw.split("#")[0].split()
        units.update(words[:1])
    return units


def copy_repository(root: Path, target: Path) -> None:
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for entry in root.iterdir():
        if entry.name in COPY_SKIP:
            continue
        if entry.is_dir():
            shutil.copytree(entry, target / entry.name, ignore=shutil.ignore_patterns(*COPY_SKIP))
        else:
            shutil.copy2(entry, target / entry.name)


# write the faulty line into the copy; returns an error, or '' on success
def apply_fault(copy: Path, row: dict[str, str]) -> str:
    path = copy / row["file"]
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return f"line {number} of {row['file']} is gone ({len(matches)} lines hold its text)"
        number = matches[0]
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return ""


# a row's entry is TEST, or TEST:CASE for one cocotb case of TEST
def split_entry(entry: str) -> tuple[str, str]:
    test, _, case = entry.partition(":")
    return test, case


def entry_label(entry: str) -> str:
    return re.sub(r"[^\w.-]", "_", entry)


# the cases of one run in their order, as (name, outcome), where a case that the
# end of the simulation kept from starting is 'unreached', not 'failed'; None
# without a readable results file
def read_cases(results: Path) -> list[tuple[str, str]] | None:
    try:
        root = ET.parse(results).getroot()
    except (OSError, ET.ParseError):
        return None
    cases = []
    ended = False
    for case in root.iter("testcase"):
        bad = case.findall("failure") + case.findall("error")
        if not bad:
            outcome = "skipped" if case.find("skipped") is not None else "passed"
        elif bad[0].get("type", "").endswith("SimFailure"):
            outcome = "unreached" if ended else "failed"
            ended = True
        else:
            outcome = "failed"
        cases.append((case.get("name", ""), outcome))
    return cases


# processor seconds (user and system) of one simulator run, 0 if not timed; the
# figures are on the last line, below the exit status of a failed run
def processor_seconds(run_dir: Path) -> float:
    try:
        figures = (run_dir / "sim.time").read_text().splitlines()[-1].split()
        return float(figures[1]) + float(figures[2])
    except (OSError, ValueError, IndexError):
        return 0.0


# run one entry of a row in a copy: ('passed'|'failed'|'not-run', detail, processor s)
def run_test(copy: Path, entry: str, args: argparse.Namespace) -> tuple[str, str, float]:
    test, case = split_entry(entry)
    command = [
        "make", "-C", str(copy), "--no-print-directory", f"VENV={args.venv}",
        f"TEST_TIMEOUT={args.timeout}", "TIMEOUT_SCALE=1", f"test-{test}",
    ]
    environment = dict(os.environ)
    environment.pop("COCOTB_TEST_FILTER", None)
    if case:
        environment["COCOTB_TEST_FILTER"] = rf"(^|\.){re.escape(case)}$"
    log = copy / f"make-{entry_label(entry)}.log"
    with log.open("w") as out:
        subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, env=environment, check=False)
    run_dir = copy / "build" / test
    seconds = processor_seconds(run_dir)
    try:
        built = int((run_dir / "build.rc").read_text().split()[0]) == 0
    except (OSError, ValueError, IndexError):
        return "not-run", f"{entry}: no build result, see {log}", seconds
    if not built:
        return "not-run", f"{entry}: the design does not build, see {run_dir / 'sim.log'}", seconds
    # a wall-clock time-out is no kill; only the testbench's cycle watchdog is
    try:
        if int((run_dir / "sim.rc").read_text().split()[0]) == 124:
            return "not-run", f"{entry}: wall-clock time-out, see {run_dir / 'sim.log'}", seconds
    except (OSError, ValueError, IndexError):
        pass
    try:
        verdict, _, summary = (run_dir / "status").read_text().strip().partition(" ")
    except OSError:
        return "not-run", f"{entry}: no test status, see {log}", seconds

    # A filter that selects no case leaves a results file without cases, which
    # the test's own check fails. That is a wrong name in the table, not a kill.
    cases = read_cases(run_dir / "results.xml")
    if case and cases is not None and [name for name, _ in cases] != [case]:
        ran = " ".join(name for name, _ in cases) or "none"
        return "not-run", f"{entry}: case {case} did not run alone (cases run: {ran})", seconds
    failed = [name for name, outcome in cases or [] if outcome == "failed"]
    if failed:
        summary += f"; failed {' '.join(failed)}"
    return ("passed" if verdict == "passed" else "failed"), f"{entry}: {summary}", seconds


# apply one fault and run its entries until one fails: (result, detail, wall s,
# processor s, the killing entry or '')
def run_mutant(row: dict[str, str], root: Path, args: argparse.Namespace) -> tuple:
    started = time.monotonic()
    copy = args.build / row["id"]
    copy_repository(root, copy)
    error = apply_fault(copy, row)
    if error:
        return "not-run", error, time.monotonic() - started, 0.0, ""
    details = []
    spent = 0.0
    for entry in row["test"].split():
        verdict, detail, seconds = run_test(copy, entry, args)
        details.append(detail)
        spent += seconds
        if verdict == "not-run":
            return "not-run", detail, time.monotonic() - started, spent, ""
        if verdict == "failed":
            shutil.rmtree(copy)
            return "killed", detail, time.monotonic() - started, spent, entry
    return "survived", "; ".join(details), time.monotonic() - started, spent, ""


# the unchanged run of one entry, a named case alone
def run_baseline(entry: str, root: Path, args: argparse.Namespace) -> tuple[str, str, float]:
    copy = args.build / f"base-{entry_label(entry)}"
    copy_repository(root, copy)
    verdict, detail, seconds = run_test(copy, entry, args)
    if verdict == "passed":
        shutil.rmtree(copy)
    return verdict, detail, seconds


# Results of a make test of the same tree that runs beside this one, for the
# killing entries: each status must be newer than the file that marks that run's
# start, and a passing test stands for each of its cases. An entry whose test
# this make test does not run, or whose result has not come by the deadline,
# gets its own unchanged run.
def shared_baselines(entries: list[str], root: Path, args: argparse.Namespace) -> dict:
    since = args.since.stat().st_mtime if args.since else 0.0
    deadline = time.monotonic() + args.timeout
    ran = [entry for entry in entries
           if args.baseline_tests is None or split_entry(entry)[0] in args.baseline_tests]
    found = {}
    while True:
        for entry in ran:
            test = split_entry(entry)[0]
            status = args.baselines / test / "status"
            if entry in found or not status.is_file() or status.stat().st_mtime < since:
                continue
            verdict, _, summary = status.read_text().strip().partition(" ")
            found[entry] = ("passed" if verdict == "passed" else "failed",
                            f"{test}: {summary} (in make test)", 0.0)
        if len(found) == len(ran) or time.monotonic() > deadline:
            break
        time.sleep(5)
    late = [entry for entry in entries if entry not in found]
    print(f"unchanged runs: {len(found)} from make test, {len(late)} run here")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        found.update(zip(late, pool.map(lambda e: run_baseline(e, root, args), late)))
    return found


def main() -> int:
    parser = argparse.ArgumentParser(description="run the mutants of the joined units")
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.csv"))
    parser.add_argument("--joined", type=Path, default=Path("dv/mutants/joined.txt"))
    parser.add_argument("--build", type=Path, default=Path("build/mutants"))
    parser.add_argument("--venv", type=Path, required=True)
    parser.add_argument("--registered", required=True, help="names of the registered tests")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=180, help="seconds for one test")
    parser.add_argument("--baselines", type=Path,
                        help="build folder of a make test of the same tree run beside this one")
    parser.add_argument("--since", type=Path, help="file written when that make test began")
    parser.add_argument("--baseline-tests", type=str.split,
                        help="the tests that that make test runs (default: every test)")
    parser.add_argument("ids", nargs="*", help="rows to run (default: every row of a joined unit)")
    args = parser.parse_args()

    root = Path.cwd()
    args.build = args.build.resolve()
    args.venv = args.venv.resolve()
    if args.baselines:
        args.baselines = args.baselines.resolve()
    if not (args.venv / "bin" / "python").is_file():
        raise SystemExit(f"no python environment in {args.venv}")
    table = read_table(args.table)
    joined = read_joined(args.joined)
    registered = set(args.registered.split())

    problems = []
    ids = [row["id"] for row in table]
    if len(set(ids)) != len(ids):
        problems.append("the table repeats an id")
    waived = [row for row in table if row["waiver"].strip()]
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} waivers, at most {MAX_WAIVERS} are allowed")

    if args.ids:
        rows = [row for row in table if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in rows}
        problems += [f"no row {name}" for name in sorted(missing)]
    else:
        rows = [row for row in table if row["unit"] in joined]
    for row in rows:
        entries = row["test"].split()
        unknown = [entry for entry in entries
                   if split_entry(entry)[0] not in registered or entry.endswith(":")]
        if unknown or not entries:
            problems.append(f"{row['id']} names no registered test ({' '.join(unknown)})")
    for problem in problems:
        print(f"FAILED {problem}")
    if problems:
        return 1
    if not rows:
        print("FAILED no row of a joined unit to run")
        return 1

    args.build.mkdir(parents=True, exist_ok=True)
    print(f"{len(rows)} mutants of {', '.join(sorted({r['unit'] for r in rows}))}, "
          f"{args.jobs} at a time")

    # The unchanged runs of each row's first entry share the pool with the mutants,
    # so that no run of them is left for the end, unless a make test beside this
    # run gives them. A kill by a later entry of its row gets its unchanged run
    # after the mutants.
    firsts = [] if args.baselines else sorted({row["test"].split()[0] for row in rows})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        early = {entry: pool.submit(run_baseline, entry, root, args) for entry in firsts}
        mutants = [pool.submit(run_mutant, row, root, args) for row in rows]
        results = [future.result() for future in mutants]
        baseline = {entry: future.result() for entry, future in early.items()}

    # a kill counts only if the entry passes without the fault
    killers = sorted({killer for result, *_, killer in results if result == "killed"})
    late = [entry for entry in killers if entry not in baseline]
    if args.baselines:
        baseline.update(shared_baselines(late, root, args))
    else:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            baseline.update(zip(late, pool.map(lambda e: run_baseline(e, root, args), late)))
    for index, (result, detail, seconds, spent, entry) in enumerate(results):
        if result == "killed" and baseline[entry][0] != "passed":
            results[index] = ("not-run", f"{entry} fails without the fault ({baseline[entry][1]})",
                              seconds, spent, entry)

    counts = {"killed": 0, "survived": 0, "waived": 0, "not-run": 0}
    failed = False
    report = args.build / "results.csv"
    with report.open("w", newline="") as out:
        writer = csv.writer(out, lineterminator="\n")
        writer.writerow(["id", "unit", "file", "line", "kind", "result", "seconds", "processor",
                         "detail"])
        for row, (result, detail, seconds, spent, _) in zip(rows, results):
            if result == "survived" and row["waiver"].strip():
                result = "waived"
            counts[result] += 1
            label = {"killed": "KILLED", "survived": "SURVIVED", "waived": "WAIVED",
                     "not-run": "NOT-RUN"}[result]
            print(f"{label:8s} {row['id']} {row['file']}:{row['line']} ({row['kind']}) "
                  f"{row['old']!r} -> {row['new']!r}: {detail}")
            if result == "waived":
                print(f"         waiver: {row['waiver']}")
            failed |= result in ("survived", "not-run")
            writer.writerow([row["id"], row["unit"], row["file"], row["line"], row["kind"], result,
                             f"{seconds:.0f}", f"{spent:.0f}", detail])
    print(f"{counts['killed']} killed, {counts['survived']} survived, {counts['waived']} waived, "
          f"{counts['not-run']} not run (results in {report})")
    print(f"simulator processor seconds: {sum(result[3] for result in results):.0f} on the "
          f"faults, {sum(run[2] for run in baseline.values()):.0f} on unchanged runs")
    return 1 if failed else 0


if __name__ == "__main__":
    os.environ.pop("MAKEFLAGS", None)
    sys.exit(main())
