#!/usr/bin/env python3
import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def judge(run_dir: Path) -> tuple[bool, str, list[str]]:
    details: list[str] = []
    rc_file = run_dir / "sim.rc"
    try:
        rc = int(rc_file.read_text().split()[0])
    except (OSError, ValueError, IndexError):
        return False, "no simulator exit code", details

    results = run_dir / "results.xml"
    if not results.is_file():
        return False, f"no results.xml (simulator exit {rc})", details
    try:
        root = ET.parse(results).getroot()
    except ET.ParseError as err:
        return False, f"results.xml unreadable: {err}", details

    cases = root.findall(".//testcase")
    passed = failed = skipped = 0
    for case in cases:
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = case.findall("failure") + case.findall("error")
        if bad:
            failed += 1
            message = (bad[0].get("message") or "").splitlines()
            details.append(f"{name}: {message[0] if message else 'failed'}")
        elif case.find("skipped") is not None:
            skipped += 1
            details.append(f"{name}: skipped")
        else:
            passed += 1

    counts = f"{passed} cases passed, {failed} failed, {skipped} skipped"
    if not cases:
        return False, "no test case ran", details
    if failed:
        return False, counts, details
    if passed == 0:
        return False, f"every case skipped ({counts})", details
    if rc == 124:
        return False, f"timed out ({counts})", details
    if rc != 0:
        return False, f"simulator exit {rc} ({counts}), see sim.log", details
    return True, counts, details


def main() -> int:
    parser = argparse.ArgumentParser(description="judge one cocotb run and write DIR/status")
    parser.add_argument("--name", required=True)
    parser.add_argument("--dir", required=True, type=Path)
    args = parser.parse_args()

    ok, summary, details = judge(args.dir)
    verdict = "passed" if ok else "failed"
    (args.dir / "status").write_text(f"{verdict} {summary}\n")
    print(f"{verdict.upper()} {args.name}: {summary}")
    for line in details:
        print(f"  {line}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
