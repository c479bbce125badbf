#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((?:MET|VIOLATED)\)\s*$")
POINT = re.compile(r"^(Startpoint|Endpoint): (\S+)")
CORNER = re.compile(r"^Corner: (\S+)")
ROUTE_DONE = "[INFO DRT-0198] Complete detail routing."
AREA = re.compile(r"^Design area \S+ um\^2 \S+% utilization\.$")
WARNING = re.compile(r"^Warning: There (?:is|are) (\d+) (.+)$")
VERDICT = re.compile(r"^check_setup (passed|failed)$")


CHECKS = ("setup_wc", "hold_wc", "setup_bc", "hold_bc")


class ReportError(Exception):
    pass


def metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"no {path}")
    data = json.loads(path.read_text())
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path} has no {', '.join(missing)}")
    return [data[key] for key in keys]


def worst_path(path, corner):
    """Worst slack of the report, which holds one path per path group, all at one corner."""
    if not path.is_file():
        raise ReportError(f"no {path}")
    paths = []
    points = {}
    corners = set()
    for line in path.read_text().splitlines():
        match = CORNER.match(line)
        if match:
            corners.add(match.group(1))
            continue
        match = POINT.match(line)
        if match:
            if match.group(1) in points:
                raise ReportError(f"a path without its slack in {path}")
            points[match.group(1)] = match.group(2)
            continue
        match = SLACK.match(line)
        if match:
            if len(points) != 2:
                raise ReportError(f"a slack without its start and end points in {path}")
            paths.append((float(match.group(1)), points["Startpoint"], points["Endpoint"]))
            points = {}
    if not paths or points:
        raise ReportError(f"cannot parse a path with its slack in {path}")
    if corners != {corner}:
        raise ReportError(f"{path} is not of corner {corner} alone")
    return min(paths)


def setup_check(path):
    """Number of pins, ports and loops that check_setup flags, and its warnings."""
    if not path.is_file():
        raise ReportError(f"no {path}")
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    if not lines or not VERDICT.match(lines[-1]):
        raise ReportError(f"{path} does not end with the verdict of check_setup")
    count = 0
    warnings = []
    for line in lines[:-1]:
        match = WARNING.match(line)
        if match:
            count += int(match.group(1))
            warnings.append(line)
        elif not (line[0].isspace() and warnings):
            raise ReportError(f"cannot parse {line.strip()!r} in {path}")
    passed = VERDICT.match(lines[-1]).group(1) == "passed"
    if passed == bool(warnings):
        raise ReportError(f"the verdict of {path} does not match its warnings")
    return count, warnings


def routed(path):
    """Whether the detailed route log shows every net routed.

    The flow stops with "Design has unrouted nets" when its own check finds one, and reports the
    design area only after that check has passed, so a log whose detailed route completed and
    that then reports the area and writes 5_2_route.odb has every net routed.
    """
    if not path.is_file():
        raise ReportError(f"no {path}")
    lines = path.read_text(errors="replace").splitlines()
    if any("unrouted nets" in line for line in lines):
        return False
    done = [index for index, line in enumerate(lines) if line.strip() == ROUTE_DONE]
    if not done:
        raise ReportError(f"{path} does not show detailed routing complete")
    after = lines[done[-1]:]
    area = [index for index, line in enumerate(after) if AREA.match(line.strip())]
    if not area or not any(line.startswith("write_db ") and line.rstrip().endswith("/5_2_route.odb")
                           for line in after[area[-1]:]):
        raise ReportError(f"{path} does not show the check of unrouted nets passed")
    return True


def unit_row(folder):
    logs = list(folder.glob("logs/asap7/*/base"))
    reports = list(folder.glob("reports/asap7/*/base"))
    if len(logs) != 1 or len(reports) != 1:
        raise ReportError(f"{folder} holds no single flow run")
    logs, reports = logs[0], reports[0]
    count, area, util = metrics(
        logs / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__area",
            "finish__design__instance__utilization",
        ],
    )
    (drc,) = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    every_net = routed(logs / "5_2_route.log")
    untimed, warnings = setup_check(reports / "6_check_setup.rpt")
    slacks = {
        check: worst_path(reports / f"6_{check}.rpt", check.split("_")[1].upper())
        for check in CHECKS
    }
    return {
        "unit": logs.parent.name,
        "slacks": slacks,
        "cells": int(count),
        "area": float(area),
        "util": 100.0 * float(util),
        "drc": int(drc),
        "routed": every_net,
        "untimed": untimed,
        "warnings": warnings,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", type=Path, help="unit folders of make pnr")
    parser.add_argument("--paths", action="store_true", help="also print the worst paths")
    args = parser.parse_args()

    header = f"{'unit':<22} {'setup WC ps':>11} {'hold WC ps':>10} {'setup BC ps':>11} " \
        f"{'hold BC ps':>10} {'cells':>8} {'area um2':>10} {'util %':>6} {'DRC':>5} {'routed':>6} " \
        f"{'untimed':>7}  result"
    print(header)
    print("-" * len(header))
    failed = False
    for folder in args.folders:
        try:
            row = unit_row(folder)
        except (ReportError, ValueError) as error:
            print(f"{folder.name:<22} missing report: {error}")
            failed = True
            continue
        slacks = [row["slacks"][check][0] for check in CHECKS]
        good = min(slacks) >= 0 and row["drc"] == 0 and row["routed"] and row["untimed"] == 0
        failed |= not good
        print(f"{row['unit']:<22} {slacks[0]:>11.1f} {slacks[1]:>10.1f} {slacks[2]:>11.1f} "
              f"{slacks[3]:>10.1f} {row['cells']:>8} {row['area']:>10.1f} {row['util']:>6.1f} "
              f"{row['drc']:>5} {'yes' if row['routed'] else 'NO':>6} {row['untimed']:>7}  "
              f"{'pass' if good else 'FAIL'}")
        for warning in row["warnings"]:
            print(f"  {warning}")
        if args.paths:
            print(f"  folder: {folder}")
            for check in CHECKS:
                _, start, end = row["slacks"][check]
                print(f"  worst {check.replace('_', ' ').upper()}: {start} -> {end}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
