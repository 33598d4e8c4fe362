#!/usr/bin/env python3
import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NO_PATH_PS = 1e6  # a slack above this means no path was constrained

TIMING_LINE = re.compile(
    r"^pnr_timing (\S+) (setup|hold) worst (\S+) total (\S+)$"
)
UNROUTED_LINE = re.compile(r"^pnr_timing unrouted (\d+)$")
ELAPSED_LINE = re.compile(
    r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\."
)


class Miss(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Miss(f"missing {path}")
    with path.open() as handle:
        return json.load(handle)


def metric(data, key, path):
    if key not in data:
        raise Miss(f"no {key} in {path}")
    return data[key]


def run_folders(work_home):
    logs = sorted(work_home.glob("logs/*/*/base"))
    if len(logs) != 1:
        raise Miss(f"expected one flow run under {work_home}, found {len(logs)}")
    platform, nickname = logs[0].parent.parent.name, logs[0].parent.name
    reports = work_home / "reports" / platform / nickname / "base"
    return nickname, logs[0], reports


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


# DESIGN FIGURES
def design(logs):
    path = logs / "6_report.json"
    data = read_json(path)
    return {
        "cells": metric(data, "finish__design__instance__count__stdcell", path),
        "macros": metric(data, "finish__design__instance__count__macros", path),
        "core_area": metric(data, "finish__design__core__area", path),
        "utilization": metric(data, "finish__design__instance__utilization", path),
    }


# ROUTING
# The router's own count and its violation file must agree.
def routing(logs, reports):
    path = logs / "5_2_route.json"
    count = metric(read_json(path), "detailedroute__route__drc_errors", path)
    drc_file = reports / "5_route_drc.rpt"
    if not drc_file.is_file():
        raise Miss(f"missing {drc_file}")
    listed = sum(
        1 for line in drc_file.read_text().splitlines()
        if line.startswith("violation type")
    )
    if listed != count:
        raise Miss(f"{drc_file} lists {listed} violations, the route log {count}")
    return count


# SLACK PER CORNER
def timing(logs):
    path = logs / "pnr_timing.log"
    if not path.is_file():
        raise Miss(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        if not line.startswith("pnr_timing "):
            continue
        match = TIMING_LINE.match(line)
        if match:
            key = (match.group(1), match.group(2))
            if key in slack:
                raise Miss(f"{path}: {key[0]} {key[1]} given twice")
            try:
                figures = (float(match.group(3)), float(match.group(4)))
            except ValueError:
                raise Miss(f"{path}: unparsed line: {line}")
            if not all(math.isfinite(value) for value in figures):
                raise Miss(f"{path}: unparsed line: {line}")
            slack[key] = figures
            continue
        match = UNROUTED_LINE.match(line)
        if match and unrouted is None:
            unrouted = int(match.group(1))
            continue
        raise Miss(f"{path}: unparsed line: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Miss(f"{path}: no {check} slack at {corner}")
    if unrouted is None:
        raise Miss(f"{path}: no unrouted net count")
    return slack, unrouted


# RUN TIME AND MEMORY
def resources(logs):
    wall = 0.0
    peak = 0
    steps = 0
    for path in sorted(logs.glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            if "Elapsed time:" not in line:
                continue
            match = ELAPSED_LINE.search(line)
            if not match:
                raise Miss(f"{path}: unparsed line: {line}")
            wall += seconds(match.group(1))
            peak = max(peak, int(match.group(2)))
            steps += 1
    if steps == 0:
        raise Miss(f"no step times in {logs}")
    return wall, peak


def report(work_home):
    nickname, logs, reports = run_folders(work_home)
    print(f"{nickname} ({work_home})")
    figures = design(logs)
    drc = routing(logs, reports)
    slack, unrouted = timing(logs)
    wall, peak = resources(logs)

    print(f"  cells {figures['cells']}, macros {figures['macros']}, "
          f"core area {figures['core_area']:.1f} um^2, "
          f"utilization {100 * figures['utilization']:.1f}%")
    misses = []
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slack[(corner, check)]
            print(f"  {corner} {check:5s} worst {worst:+9.1f} ps, total {total:+10.1f} ps")
            if worst < 0 or total < 0:
                misses.append(f"negative {check} slack at {corner}")
            if worst > NO_PATH_PS:
                misses.append(f"no constrained {check} path at {corner}")
    print(f"  routed DRC violations {drc}, unrouted nets {unrouted}")
    print(f"  step time {wall / 60:.1f} min, peak memory {peak / 1048576:.2f} GiB")
    if drc:
        misses.append(f"{drc} DRC violations")
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    return misses


def main():
    parser = argparse.ArgumentParser(
        description="Read the OpenROAD flow reports of layout runs and fail on any miss."
    )
    parser.add_argument("work_homes", nargs="+", type=Path,
                        help="WORK_HOME folder of one flow run")
    args = parser.parse_args()

    failed = []
    for work_home in args.work_homes:
        try:
            misses = report(work_home)
        except (Miss, OSError, json.JSONDecodeError) as error:
            print(f"  cannot read {work_home}: {error}")
            misses = ["reports incomplete"]
        for miss in misses:
            print(f"  MISS: {miss}")
        print(f"  {'FAIL' if misses else 'PASS'}")
        if misses:
            failed.append(str(work_home))

    print(f"{len(args.work_homes) - len(failed)} of {len(args.work_homes)} runs pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
