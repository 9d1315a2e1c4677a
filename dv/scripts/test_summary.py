#!/usr/bin/env python3
import argparse
import sys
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


def main() -> int:
    parser = argparse.ArgumentParser(description="sum up the registered tests")
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--known", required=True, type=Path)
    parser.add_argument("--registered", required=True)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    registered = set(args.registered.split())
    known = read_known(args.known)
    passed = failed = skipped = 0

    for name in sorted(set(known) - registered):
        print(f"FAILED {name}: listed as a known failure but not registered")
        failed += 1

    for name in args.tests:
        status_file = args.build / name / "status"
        try:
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
            print(f"PASSED {name}: {summary}")
            passed += 1
        else:
            print(f"FAILED {name}: {summary}")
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
