#!/usr/bin/env python3
import argparse
import sys
import time
from pathlib import Path


def read_known(path: Path) -> dict[str, str]:
    known: dict[str, str] = {}
    if not path.is_file():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition("#")
        name = name.strip()
        if not reason.strip():
            raise SystemExit(f"{path}:{number}: {name} has no reason after '#'")
        known[name] = reason.strip()
    return known


def fresh(path: Path, since: float) -> bool:
    return path.is_file() and path.stat().st_mtime >= since


# Results of the tests that a coverage run beside this make test runs for it: each
# status must be newer than the file written when the two began. The wait ends when
# every status is in, when the coverage run writes its done file, or at the deadline.
def wait_shared(args: argparse.Namespace, names: list[str]) -> None:
    since = args.since.stat().st_mtime if args.since else 0.0
    deadline = time.monotonic() + args.wait
    done = args.shared_build / "done"
    while time.monotonic() < deadline and not fresh(done, since):
        if all(fresh(args.shared_build / name / "status", since) for name in names):
            return
        time.sleep(10)


def main() -> int:
    parser = argparse.ArgumentParser(description="sum up the registered tests")
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--known", required=True, type=Path)
    parser.add_argument("--registered", required=True)
    parser.add_argument("--shared", default="", help="tests run by the coverage run beside")
    parser.add_argument("--shared-build", type=Path, help="build folder of that coverage run")
    parser.add_argument("--since", type=Path, help="file written when both runs began")
    parser.add_argument("--wait", type=int, default=3600, help="seconds to wait for them")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    registered = set(args.registered.split())
    known = read_known(args.known)
    shared = [name for name in args.shared.split() if name in args.tests]
    if shared and not args.shared_build:
        raise SystemExit("--shared needs --shared-build")
    if shared:
        wait_shared(args, shared)
    since = args.since.stat().st_mtime if args.since else 0.0
    passed = failed = skipped = 0

    for name in sorted(set(known) - registered):
        print(f"FAILED {name}: listed as a known failure but not registered")
        failed += 1

    for name in args.tests:
        status_file = args.build / name / "status"
        where = ""
        if name in shared:
            status_file = args.shared_build / name / "status"
            where = " (coverage run)"
        try:
            if where and not fresh(status_file, since):
                raise OSError
            verdict, _, summary = status_file.read_text().strip().partition(" ")
        except OSError:
            verdict, summary = "failed", "did not run to a result"
        if name in known:
            if verdict == "passed":
                print(f"FAILED {name}: passes but is listed as a known failure ({known[name]})")
                failed += 1
            else:
                print(f"KNOWN  {name}: {known[name]}")
                skipped += 1
        elif verdict == "passed":
            print(f"PASSED {name}: {summary}{where}")
            passed += 1
        else:
            print(f"FAILED {name}: {summary}{where}")
            failed += 1

    if not args.tests:
        print("no test is registered")
        failed += 1

    line = f"{passed} passed, {failed} failed"
    if skipped:
        line += f", {skipped} skipped"
    print(line)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
