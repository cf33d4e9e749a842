#!/usr/bin/env python3
"""Figures of the routed layout by corner, read from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STEPS = ("2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
         "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt",
         "5_2_route", "6_report")
RESULTS = ("6_final.v", "6_final.odb", "6_final.sdc", "6_final.gds")

CORNER_RE = re.compile(r"^corner (\S+) (setup|hold) wns (-?[0-9.]+) tns (-?[0-9.]+)$")
POWER_HEAD_RE = re.compile(r"^finish report_power$")
POWER_CORNER_RE = re.compile(r"^Corner: (\S+)$")
POWER_TOTAL_RE = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+([0-9.eE+-]+)\s+100\.0%$")
PERIOD_RE = re.compile(r"^create_clock -name clk -period ([0-9.]+) ")
DRC_RE = re.compile(r"^\s*violation type: ")


class ReportError(Exception):
    pass


def lines_of(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(encoding="utf-8", errors="replace").splitlines()


def check_steps(logs, results):
    for step in STEPS:
        log = logs / f"{step}.log"
        if not log.is_file():
            raise ReportError(f"step {step} did not finish (no {log.name})")
        if any(line.startswith("[ERROR") for line in lines_of(log)):
            raise ReportError(f"step {step} reported an error")
        metrics = logs / f"{step}.json"
        if metrics.is_file():
            errors = json.loads(metrics.read_text(encoding="utf-8")).get("flow__errors__count", 0)
            if errors:
                raise ReportError(f"step {step} counted {errors} errors")
    for name in RESULTS:
        if not (results / name).is_file():
            raise ReportError(f"missing result {name}")


def read_slacks(reports):
    slacks = {}
    for line in lines_of(reports / "6_corners.rpt"):
        if not line.strip():
            continue
        match = CORNER_RE.match(line)
        if not match:
            raise ReportError(f"unparsed line of 6_corners.rpt: {line}")
        corner, check, wns, tns = match.groups()
        slacks[(corner, check)] = (float(wns), float(tns))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"6_corners.rpt has no {check} line of corner {corner}")
    return slacks


def read_power(reports):
    power = {}
    section = False
    corner = None
    for line in lines_of(reports / "6_finish.rpt"):
        if POWER_HEAD_RE.match(line):
            section = True
            continue
        if not section:
            continue
        if line.startswith("=====") and power:
            break
        match = POWER_CORNER_RE.match(line)
        if match:
            corner = match.group(1)
            continue
        if line.startswith("Total"):
            match = POWER_TOTAL_RE.match(line)
            if not match or corner is None:
                raise ReportError(f"unparsed power line of 6_finish.rpt: {line}")
            power[corner] = float(match.group(4))
            corner = None
    if not section:
        raise ReportError("6_finish.rpt has no report_power section")
    for corner in CORNERS:
        if corner not in power:
            raise ReportError(f"6_finish.rpt has no total power of corner {corner}")
    return power


def read_design(logs):
    path = logs / "6_report.json"
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text(encoding="utf-8"))
    names = {
        "cells": "finish__design__instance__count__stdcell",
        "macros": "finish__design__instance__count__macros",
        "core_area": "finish__design__core__area",
        "utilization": "finish__design__instance__utilization",
    }
    design = {}
    for key, name in names.items():
        if name not in metrics:
            raise ReportError(f"6_report.json has no {name}")
        design[key] = float(metrics[name])
    return design


def read_drc(reports, logs):
    count = sum(1 for line in lines_of(reports / "5_route_drc.rpt") if DRC_RE.match(line))
    path = logs / "5_2_route.json"
    if path.is_file():
        metrics = json.loads(path.read_text(encoding="utf-8"))
        errors = metrics.get("detailedroute__route__drc_errors")
        if errors is None:
            raise ReportError("5_2_route.json has no detailedroute__route__drc_errors")
        if int(errors) != count:
            raise ReportError(f"5_route_drc.rpt lists {count} violations, the router counted {errors}")
    return count


def read_period(results):
    periods = [m.group(1) for m in map(PERIOD_RE.match, lines_of(results / "6_final.sdc")) if m]
    if len(periods) != 1:
        raise ReportError(f"6_final.sdc has {len(periods)} create_clock lines of clk")
    return float(periods[0])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--out")
    args = parser.parse_args()
    reports, logs, results = Path(args.reports), Path(args.logs), Path(args.results)

    try:
        check_steps(logs, results)
        slacks = read_slacks(reports)
        power = read_power(reports)
        design = read_design(logs)
        drc = read_drc(reports, logs)
        period = read_period(results)
    except (ReportError, ValueError, json.JSONDecodeError) as err:
        print(f"FAIL pnr {args.build} ({err})")
        return 1

    text = [
        f"build {args.build}",
        f"clock_period_ps {period:.0f}",
        f"cells {design['cells']:.0f}",
        f"macros {design['macros']:.0f}",
        f"core_area_um2 {design['core_area']:.0f}",
        f"utilization_percent {100 * design['utilization']:.1f}",
        f"drc_violations {drc}",
        "",
        f"{'corner':8}{'setup wns':>12}{'setup tns':>12}{'hold wns':>12}{'hold tns':>12}"
        f"{'power mW':>12}",
    ]
    for corner in CORNERS:
        setup, hold = slacks[(corner, "setup")], slacks[(corner, "hold")]
        text.append(f"{corner:8}{setup[0]:12.1f}{setup[1]:12.1f}{hold[0]:12.1f}{hold[1]:12.1f}"
                    f"{1000 * power[corner]:12.1f}")
    print("\n".join(text))
    if args.out:
        Path(args.out).write_text("\n".join(text) + "\n", encoding="utf-8")

    # Setup and hold at both corners, as the release requires
    misses = [f"{check} wns {slacks[(corner, check)][0]:.1f} ps at {corner}"
              for corner in CORNERS for check in ("setup", "hold")
              if slacks[(corner, check)][0] < 0]
    if drc:
        misses.append(f"{drc} DRC violations")
    if misses:
        print(f"FAIL pnr {args.build} ({', '.join(misses)})")
        return 1
    print(f"PASS pnr {args.build}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
