#!/usr/bin/env python3
"""Print the sign-off figures of finished layout runs and fail on any miss."""

import argparse
import os
import re
import sys

TIMING = re.compile(r"timing (\w+) (setup|hold) worst (-?[0-9.]+) failing (\d+)$")
NETS = re.compile(r"nets (\d+) unrouted (\d+)$")
CELLS = re.compile(r"cells (\d+) macros (\d+)$")
AREA = re.compile(r"Design area (-?[0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.?$")
# setup and hold at the slow and the fast corner
CHECKS = (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"))
RESOURCES = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, errors="replace") as handle:
        return [line.strip() for line in handle]


def signoff_figures(path):
    figures = {"timing": {}}
    for number, line in enumerate(read_lines(path), 1):
        if not line:
            continue
        timing, nets, cells = TIMING.match(line), NETS.match(line), CELLS.match(line)
        if timing:
            figures["timing"][(timing[1], timing[2])] = (float(timing[3]), int(timing[4]))
        elif nets:
            figures["nets"], figures["unrouted"] = int(nets[1]), int(nets[2])
        elif cells:
            figures["cells"], figures["macros"] = int(cells[1]), int(cells[2])
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for key in ("nets", "cells"):
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    for corner, check in CHECKS:
        if (corner, check) not in figures["timing"]:
            raise ReportError(f"{path}: no {check} figure at {corner}")
    return figures


def last_match(path, pattern, what):
    found = None
    for line in read_lines(path):
        match = pattern.search(line)
        if match:
            found = match
    if not found:
        raise ReportError(f"{path}: no {what}")
    return found


def step_resources(logs):
    steps = sorted(entry for entry in os.listdir(logs) if entry.endswith(".log") and not entry.endswith(".tmp.log"))
    if not steps:
        raise ReportError(f"no step logs in {logs}")
    seconds, peak = 0.0, 0
    for step in steps:
        found = last_match(os.path.join(logs, step), RESOURCES, "elapsed time and peak memory")
        seconds += int(found[1] or 0) * 3600 + int(found[2]) * 60 + float(found[3])
        peak = max(peak, int(found[4]))
    return seconds, peak


def check_block(name, work):
    logs = os.path.join(work, "logs", "asap7", name, "base")
    reports = os.path.join(work, "reports", "asap7", name, "base")
    figures = signoff_figures(os.path.join(reports, "6_signoff.rpt"))
    area = last_match(os.path.join(logs, "6_report.log"), AREA, "design area")
    figures["area"], figures["utilization"] = float(area[1]), float(area[2])
    drc = last_match(os.path.join(logs, "5_2_route.log"), VIOLATIONS, "router violation count")
    figures["drc"] = int(drc[1])
    figures["seconds"], figures["peak"] = step_resources(logs)
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", metavar="NAME=WORK", help="design nickname and flow work directory")
    arguments = parser.parse_args()

    failed = False
    print(f"{'block':9} {'cells':>7} {'macros':>6} {'area um2':>9} {'util':>5} {'nets':>7} {'unrouted':>8} "
          f"{'drc':>4} {'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'fail':>5} {'hours':>5} "
          f"{'GB':>5}  result")
    for run in arguments.runs:
        name, _, work = run.partition("=")
        try:
            figures = check_block(name, work)
        except ReportError as error:
            print(f"{name:9} ERROR {error}")
            failed = True
            continue
        timing = [figures["timing"][key] for key in CHECKS]
        failing = sum(endpoints for _, endpoints in timing)
        passed = (figures["unrouted"] == 0 and figures["drc"] == 0 and failing == 0
                  and all(slack >= 0 for slack, _ in timing))
        failed |= not passed
        slacks = " ".join(f"{slack:{width}.1f}" for (slack, _), width in zip(timing, (9, 8, 9, 8)))
        print(f"{name:9} {figures['cells']:7d} {figures['macros']:6d} {figures['area']:9.0f} "
              f"{figures['utilization']:4.0f}% {figures['nets']:7d} {figures['unrouted']:8d} {figures['drc']:4d} "
              f"{slacks} {failing:5d} {figures['seconds'] / 3600:5.2f} "
              f"{figures['peak'] / 1024 ** 2:5.1f}  {'PASS' if passed else 'FAIL'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
