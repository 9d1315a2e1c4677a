#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[2]
GUARD_OPEN = re.compile(r"^\s*`(ifndef|ifdef)\s+SYNTHESIS\b")
GUARD_OTHER = re.compile(r"^\s*`(ifdef|ifndef)\b")
GUARD_ELSE = re.compile(r"^\s*`else\b")
GUARD_CLOSE = re.compile(r"^\s*`endif\b")
FUNCTION_END = re.compile(r"^\s*endfunction\b")


class ReportError(Exception):
    pass


@dataclass
class Exclusion:
    where: str
    pattern: str
    lines: str
    reason: str
    used: set = field(default_factory=set)


@dataclass
class Unit:
    lines: dict = field(default_factory=dict)
    branches: dict = field(default_factory=dict)
    # every point, excluded or not
    all_lines: dict = field(default_factory=dict)
    all_branches: dict = field(default_factory=dict)


def parse_point(line):
    """One counter of a coverage data file as its fields and count."""
    body, _, count = line[3:].rstrip("\n").rpartition("' ")
    fields = {}
    for part in body.split("\x01"):
        if part:
            key, _, value = part.partition("\x02")
            fields[key] = value
    return fields, int(count)


def line_span(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def guarded_lines(path):
    """Lines that synthesis never reads: the `ifndef SYNTHESIS side of every such guard."""
    lines = set()
    stack = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        opened = GUARD_OPEN.match(text)
        if opened:
            stack.append(opened.group(1) == "ifndef")
        elif GUARD_OTHER.match(text):
            stack.append(None)
        elif GUARD_ELSE.match(text) and stack and stack[-1] is not None:
            stack[-1] = not stack[-1]
        elif GUARD_CLOSE.match(text) and stack:
            stack.pop()
        elif True in stack:
            lines.add(number)
    return lines


def function_lines(path, name):
    """Lines of the named function, from its header to endfunction."""
    header = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    lines = set()
    inside = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if header.match(text):
            inside = True
        if inside:
            lines.add(number)
            if FUNCTION_END.match(text):
                inside = False
    return lines


def path_match(relative, pattern):
    """A glob whose wildcards stay within one folder."""
    parts = relative.split("/")
    wanted = pattern.split("/")
    return len(parts) == len(wanted) and all(
        fnmatch.fnmatchcase(part, want) for part, want in zip(parts, wanted))


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            raise ReportError(f"{path}:{number}: needs a file pattern, lines and a reason")
        pattern, lines, reason = parts
        if lines not in ("all", "guarded") and not re.fullmatch(
                r"function:\w+|\d+(-\d+)?(,\d+(-\d+)?)*", lines):
            raise ReportError(
                f"{path}:{number}: lines must be all, guarded, function:NAME or a list of ranges")
        exclusions.append(Exclusion(f"{path.name}:{number}", pattern, lines, reason))
    return exclusions


def excluded_lines(exclusions, relative, source):
    """Lines of one file taken out by the exclusions, each with the exclusion that took it."""
    taken = {}
    for exclusion in exclusions:
        if not path_match(relative, exclusion.pattern):
            continue
        if exclusion.lines == "all":
            lines = set(range(1, len(source.read_text().splitlines()) + 1))
        elif exclusion.lines == "guarded":
            lines = guarded_lines(source)
        elif exclusion.lines.startswith("function:"):
            lines = function_lines(source, exclusion.lines.partition(":")[2])
        else:
            lines = line_span(exclusion.lines)
        for line in lines:
            taken.setdefault(line, exclusion)
    return taken


def collect(data, scope, exclusions):
    units = defaultdict(Unit)
    exclusion_cache = {}
    for raw in data.read_text(encoding="utf-8", errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        fields, count = parse_point(raw)
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        source = Path(fields["f"])
        try:
            relative = source.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            continue
        if not any(path_match(relative, pattern) for pattern in scope):
            continue
        if relative not in exclusion_cache:
            exclusion_cache[relative] = excluded_lines(exclusions, relative, ROOT / relative)
        taken = exclusion_cache[relative]
        unit = units[relative]
        start = int(fields["l"])
        covered = set(line_span(fields.get("S", ""))) or {start}

        if kind == "branch":
            key = (start, fields.get("o", ""), fields.get("S", ""))
            unit.all_branches[key] = unit.all_branches.get(key, 0) + count
            if start in taken:
                taken[start].used.add((relative, start, fields.get("o", "")))
            else:
                unit.branches[key] = unit.branches.get(key, 0) + count
        for line in covered:
            unit.all_lines[line] = unit.all_lines.get(line, 0) + count
            if line in taken:
                taken[line].used.add((relative, line))
            else:
                unit.lines[line] = unit.lines.get(line, 0) + count
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    if not total:
        return f"{'-':>15}"
    return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%"


def cover_points(folders):
    """Bins of every testbench cover point, summed over the exported files of the runs."""
    bins = defaultdict(lambda: defaultdict(int))
    files = 0
    for folder in folders:
        for path in sorted(folder.glob("coverage_*.yml")):
            files += 1
            for name, item in (yaml.safe_load(path.read_text()) or {}).items():
                for bin_name, hits in (item.get("bins:_hits") or {}).items():
                    bins[name][str(bin_name)] += int(hits)
    return bins, files


def main():
    parser = argparse.ArgumentParser(description="line and branch coverage of the RTL")
    parser.add_argument("--data", required=True, type=Path, help="merged coverage data")
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--scope", nargs="+", default=["rtl/*.sv"])
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", type=Path, help="file that receives every uncovered point")
    parser.add_argument("--runs", nargs="*", type=Path, default=[],
                        help="test folders whose exported cover points are summed")
    args = parser.parse_args()

    try:
        if not args.data.is_file():
            raise ReportError(f"no coverage data in {args.data}")
        exclusions = read_exclusions(args.exclusions)
        units = collect(args.data, args.scope, exclusions)
    except (OSError, ReportError, ValueError, KeyError) as error:
        print(f"coverage: {error}")
        return 1
    if not units:
        print(f"coverage: {args.data} holds no point in {' '.join(args.scope)}")
        return 1

    failed = False
    total = {"line": [0, 0], "branch": [0, 0]}
    raw = {"line": [0, 0], "branch": [0, 0]}
    uncovered = []
    print(f"{'unit':<22} {'lines':>15} {'branches':>15}")
    for relative in sorted(units):
        unit = units[relative]
        line_hit = sum(1 for count in unit.lines.values() if count)
        branch_hit = sum(1 for count in unit.branches.values() if count)
        total["line"][0] += line_hit
        total["line"][1] += len(unit.lines)
        total["branch"][0] += branch_hit
        total["branch"][1] += len(unit.branches)
        raw["line"][0] += sum(1 for count in unit.all_lines.values() if count)
        raw["line"][1] += len(unit.all_lines)
        raw["branch"][0] += sum(1 for count in unit.all_branches.values() if count)
        raw["branch"][1] += len(unit.all_branches)
        line_pct = percent(line_hit, len(unit.lines))
        branch_pct = percent(branch_hit, len(unit.branches))
        flag = "  below target" if min(line_pct, branch_pct) < args.target else ""
        print(f"{Path(relative).stem:<22} {figure(line_hit, len(unit.lines))}"
              f" {figure(branch_hit, len(unit.branches))}{flag}")
        uncovered += [f"{relative}:{line} line" for line, count in sorted(unit.lines.items())
                      if not count]
        uncovered += [f"{relative}:{line} branch {comment}"
                      for (line, comment, _), count in sorted(unit.branches.items()) if not count]

    line_pct = percent(*total["line"])
    branch_pct = percent(*total["branch"])
    print(f"{'overall':<22} {figure(*total['line'])} {figure(*total['branch'])}")
    print(f"{'without exclusions':<22} {figure(*raw['line'])} {figure(*raw['branch'])}")

    print(f"exclusions: {len(exclusions)} entries took out "
          f"{sum(len(exclusion.used) for exclusion in exclusions)} lines and branches")
    for exclusion in exclusions:
        if not exclusion.used:
            print(f"coverage: exclusion {exclusion.where} ({exclusion.pattern} {exclusion.lines}) "
                  "matches no point")
            failed = True

    if args.uncovered:
        args.uncovered.write_text("".join(f"{item}\n" for item in uncovered))

    if args.runs:
        bins, files = cover_points(args.runs)
        if not files:
            print("coverage: no test exported its cover points")
            failed = True
        # every bin of every exported cover point is required
        for name in sorted(bins):
            missed = [bin_name for bin_name, hits in bins[name].items() if not hits]
            state = f"missed {', '.join(missed)}" if missed else "every bin hit"
            print(f"cover point {name}: {state}")
            failed |= bool(missed)

    for kind, value in (("line", line_pct), ("branch", branch_pct)):
        if value < args.target:
            print(f"coverage: {kind} coverage {value:.1f}% is below the target of {args.target:g}%")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
