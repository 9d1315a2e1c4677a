#!/usr/bin/env python3
"""Prints the sign-off figures of layout runs from the flow's reports.

Each argument is the folder of one run (build/pnr/RUN). Exits 1 when a report
is missing or a line cannot be read, and 2 when a run misses a criterion.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$")
NETS = re.compile(r"^signal nets routed (\d+) unrouted (\d+)$")
GAPS = re.compile(r"^constraint gaps (\d+)$")
SECTION = re.compile(r"^corner (\S+) (max|min)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text().splitlines()


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def corner_figures(path):
    slacks = {}
    violated = set()
    nets = None
    gaps = None
    gap_lines = []
    section = None
    for line in read_text(path):
        match = SECTION.match(line)
        if match:
            section = (match.group(1), match.group(2))
            continue
        match = NETS.match(line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        match = GAPS.match(line)
        if match:
            gaps = int(match.group(1))
            section = None
            continue
        if line.startswith("gap "):
            gap_lines.append(line[4:].strip())
            continue
        # one worst path for each clock group of the section; a slack that
        # rounds to 0.0 may still be VIOLATED
        match = SLACK.match(line)
        if match:
            if section is None:
                raise ReportError(f"{path}: slack line outside a corner section: {line.strip()}")
            slack = float(match.group(1))
            slacks[section] = min(slacks.get(section, slack), slack)
            if match.group(2) == "VIOLATED":
                violated.add(section)
        elif "No paths found" in line:
            raise ReportError(f"{path}: no path in section {section}")
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slacks:
                raise ReportError(f"{path}: no {delay} slack at corner {corner}")
    if nets is None:
        raise ReportError(f"{path}: no count of routed nets")
    if gaps is None:
        raise ReportError(f"{path}: no count of constraint gaps")
    if gaps != len(gap_lines):
        raise ReportError(f"{path}: {gaps} constraint gaps counted, {len(gap_lines)} listed")
    return slacks, violated, nets, gap_lines


def drc_count(path):
    # the router's report lists one violation per "violation type" line
    count = 0
    for line in read_text(path):
        if line.startswith("violation type:"):
            count += 1
        elif line.startswith(("\t", " ", "  ")) or not line.strip():
            continue
        else:
            raise ReportError(f"{path}: unread line: {line.strip()}")
    return count


def synth_cells(path):
    for line in read_text(path):
        fields = line.split()
        if len(fields) == 2 and fields[0] == "cells":
            return int(fields[1])
    raise ReportError(f"{path}: no cell count")


def run_figures(folder):
    name = folder.name
    reports = folder / "flow" / "reports" / "asap7" / name / "base"
    logs = folder / "flow" / "logs" / "asap7" / name / "base"
    slacks, violated, (routed, unrouted), gaps = corner_figures(reports / "6_corners.rpt")
    drc = drc_count(reports / "5_route_drc.rpt")
    route_json = logs / "5_2_route.json"
    drc_metric = metric(read_metrics(route_json), route_json, "detailedroute__route__drc_errors")
    if drc_metric != drc:
        raise ReportError(f"{name}: {drc} violations in 5_route_drc.rpt, {drc_metric} in 5_2_route.json")
    final_json = logs / "6_report.json"
    final = read_metrics(final_json)
    cells = synth_cells(folder / "synth" / "summary.rpt")
    macros = metric(final, final_json, "finish__design__instance__count__macros")
    minutes = None
    started, routed_stamp = folder / "started", folder / "routed"
    if started.is_file() and routed_stamp.is_file():
        minutes = (int(routed_stamp.read_text()) - int(started.read_text())) / 60
    return {
        "run": name,
        "cells": cells,
        "macros": macros,
        "routed": routed,
        "unrouted": unrouted,
        "drc": drc,
        "slacks": slacks,
        "violated": violated,
        "gaps": gaps,
        "minutes": minutes,
    }


def main(folders):
    header = "run        cells  macros  nets routed  unrouted  DRC  setup WC  hold WC  setup BC  hold BC  minutes"
    print(header)
    unreadable = False
    missed = False
    for folder in map(Path, folders):
        try:
            figures = run_figures(folder)
        except ReportError as error:
            print(f"{folder.name:<9}  unreadable: {error}")
            unreadable = True
            continue
        slacks = figures["slacks"]
        minutes = "-" if figures["minutes"] is None else f"{figures['minutes']:.1f}"
        print(
            f"{figures['run']:<9} {figures['cells']:>6} {figures['macros']:>7} {figures['routed']:>12}"
            f" {figures['unrouted']:>9} {figures['drc']:>4}"
            f" {slacks[('WC', 'max')]:>9.1f} {slacks[('WC', 'min')]:>8.1f}"
            f" {slacks[('BC', 'max')]:>9.1f} {slacks[('BC', 'min')]:>8.1f} {minutes:>8}"
        )
        for gap in figures["gaps"]:
            print(f"{figures['run']:<9}  constraint gap: {gap}")
        if (figures["unrouted"] or figures["drc"] or min(slacks.values()) < 0
                or figures["violated"] or figures["gaps"]):
            print(f"{figures['run']:<9}  misses a criterion")
            missed = True
    print("cells after synthesis, slack in ps at 2353 ps, minutes from synthesis to the routed netlist")
    if unreadable:
        return 1
    return 2 if missed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        print("usage: pnr_report.py RUN_FOLDER...", file=sys.stderr)
        sys.exit(1)
    sys.exit(main(sys.argv[1:]))
