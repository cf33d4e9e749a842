#!/usr/bin/env python3
"""Figures and checks of the routed layout, read from the flow's reports."""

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
ELECTRICAL_RE = re.compile(r"^(corner (\S+)|design) max_slew ([0-9]+) max_capacitance ([0-9]+) "
                           r"max_fanout ([0-9]+)$")
ELECTRICAL = ("max_slew", "max_capacitance", "max_fanout")
POWER_HEAD_RE = re.compile(r"^finish report_power$")
POWER_CORNER_RE = re.compile(r"^Corner: (\S+)$")
POWER_TOTAL_RE = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+([0-9.eE+-]+)\s+100\.0%$")
PERIOD_RE = re.compile(r"^create_clock -name clk -period ([0-9.]+) ")
SOURCE_PERIOD_RE = re.compile(r"^set clock_period ([0-9.]+)$")
SOURCE_CLOCK_RE = re.compile(r"^create_clock -name clk -period \$clock_period \[get_ports \S+\]$")
DRC_RE = re.compile(r"^\s*violation type: ")

# Lines of 6_checks.rpt. The nets, ports, endpoints and other lines come once
# each, and there must be as many unrouted and unconstrained lines as the
# counts say.
CHECK_RES = {
    "nets": re.compile(r"^nets examined ([0-9]+) unrouted ([0-9]+)$"),
    "unrouted": re.compile(r"^unrouted net (\S+)$"),
    "ports": re.compile(r"^ports inputs ([0-9]+) outputs ([0-9]+)$"),
    "port": re.compile(r"^port (\S+) lacks (input|output) (min|max)$"),
    "endpoints": re.compile(r"^endpoints examined ([0-9]+) unconstrained ([0-9]+)$"),
    "unconstrained": re.compile(r"^unconstrained endpoint (\S+)$"),
    "clock": re.compile(r"^clock (\S+) period ([0-9.]+)$"),
    "unit": re.compile(r"^unit (\S+) cells ([0-9]+) macros ([0-9]+)$"),
    "other": re.compile(r"^other cells ([0-9]+) macros ([0-9]+)$"),
}

# Unit instances of cla_top, and those of each tree under g_tree[N]
UNITS = ("u_key", "u_gen", "u_key_pipe", "u_meta_pipe", "u_ovf", "u_res", "u_ctr", "u_ecc",
         "u_upd", "u_csr")
TREE_UNITS = ("u_tree", "u_bkt")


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


def read_corners(reports):
    slacks = {}
    electrical = {}
    for line in lines_of(reports / "6_corners.rpt"):
        if not line.strip():
            continue
        match = CORNER_RE.match(line)
        if match:
            corner, check, wns, tns = match.groups()
            slacks[(corner, check)] = (float(wns), float(tns))
            continue
        match = ELECTRICAL_RE.match(line)
        if not match:
            raise ReportError(f"unparsed line of 6_corners.rpt: {line}")
        electrical[match.group(2) or "design"] = tuple(int(count) for count in match.groups()[2:])
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"6_corners.rpt has no {check} line of corner {corner}")
    for name in CORNERS + ("design",):
        if name not in electrical:
            raise ReportError(f"6_corners.rpt has no electrical line of {name}")

    # A pin that violates at any corner counts once in the design's line
    for index, kind in enumerate(ELECTRICAL):
        counts = [electrical[corner][index] for corner in CORNERS]
        if not max(counts) <= electrical["design"][index] <= sum(counts):
            raise ReportError(f"6_corners.rpt counts {electrical['design'][index]} {kind} "
                              f"violations in the design and {counts} by corner")
    return slacks, electrical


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
    periods = []
    for line in lines_of(results / "6_final.sdc"):
        if not line.startswith("create_clock"):
            continue
        match = PERIOD_RE.match(line)
        if not match:
            raise ReportError(f"unparsed create_clock line of 6_final.sdc: {line}")
        periods.append(match.group(1))
    if len(periods) != 1:
        raise ReportError(f"6_final.sdc has {len(periods)} create_clock lines of clk")
    return float(periods[0])


def read_source_period(path):
    periods = []
    clocks = 0
    for line in lines_of(path):
        line = line.strip()
        if line.startswith("set clock_period"):
            match = SOURCE_PERIOD_RE.match(line)
            if not match:
                raise ReportError(f"unparsed clock_period line of {path}: {line}")
            periods.append(float(match.group(1)))
        elif line.startswith("create_clock"):
            if not SOURCE_CLOCK_RE.match(line):
                raise ReportError(f"unparsed create_clock line of {path}: {line}")
            clocks += 1
    if len(periods) != 1 or clocks != 1:
        raise ReportError(f"{path} has {len(periods)} clock_period and {clocks} create_clock lines")
    return periods[0]


def read_checks(reports):
    lines = {key: [] for key in CHECK_RES}
    for line in lines_of(reports / "6_checks.rpt"):
        if not line.strip():
            continue
        for key, pattern in CHECK_RES.items():
            match = pattern.match(line)
            if match:
                lines[key].append(match.groups())
                break
        else:
            raise ReportError(f"unparsed line of 6_checks.rpt: {line}")
    for key in ("nets", "ports", "endpoints", "other"):
        if len(lines[key]) != 1:
            raise ReportError(f"6_checks.rpt has {len(lines[key])} {key} lines")

    examined, unrouted = map(int, lines["nets"][0])
    inputs, outputs = map(int, lines["ports"][0])
    endpoints, unconstrained = map(int, lines["endpoints"][0])
    if not examined or not inputs or not outputs or not endpoints:
        raise ReportError(f"6_checks.rpt examined {examined} nets, {inputs} inputs, "
                          f"{outputs} outputs and {endpoints} endpoints")
    for key, count in (("unrouted", unrouted), ("unconstrained", unconstrained)):
        if len(lines[key]) != count:
            raise ReportError(f"6_checks.rpt counts {count} {key} but lists {len(lines[key])}")

    clocks = {name: float(period) for name, period in lines["clock"]}
    if len(clocks) != len(lines["clock"]) or "clk" not in clocks:
        raise ReportError("6_checks.rpt has no single period of clk")
    units = {name: (int(cells), int(macros)) for name, cells, macros in lines["unit"]}
    if len(units) != len(lines["unit"]):
        raise ReportError("6_checks.rpt lists a unit twice")
    units["other"] = tuple(map(int, lines["other"][0]))
    return {
        "nets": examined,
        "unrouted": [name for (name,) in lines["unrouted"]],
        "ports": inputs + outputs,
        "port_misses": lines["port"],
        "endpoints": endpoints,
        "unconstrained": [name for (name,) in lines["unconstrained"]],
        "clocks": clocks,
        "units": units,
    }


def some_of(names, count=3):
    more = f" and {len(names) - count} more" if len(names) > count else ""
    return ", ".join(names[:count]) + more


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sdc", action="append", required=True,
                        help="constraints whose clock_period the layout must have")
    parser.add_argument("--period", type=float, required=True,
                        help="clock period of the specification, in ps")
    parser.add_argument("--trees", type=int, required=True)
    parser.add_argument("--out")
    args = parser.parse_args()
    reports, logs, results = Path(args.reports), Path(args.logs), Path(args.results)

    try:
        check_steps(logs, results)
        slacks, electrical = read_corners(reports)
        power = read_power(reports)
        design = read_design(logs)
        drc = read_drc(reports, logs)
        period = read_period(results)
        checks = read_checks(reports)
        source_periods = {path: read_source_period(Path(path)) for path in args.sdc}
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
        f"nets_examined {checks['nets']}",
        f"unrouted_nets {len(checks['unrouted'])}",
        f"ports_checked {checks['ports']}",
        f"port_delays_missing {len(checks['port_misses'])}",
        f"endpoints_examined {checks['endpoints']}",
        f"unconstrained_endpoints {len(checks['unconstrained'])}",
        "",
        f"{'corner':8}{'setup wns':>12}{'setup tns':>12}{'hold wns':>12}{'hold tns':>12}"
        f"{'power mW':>12}",
    ]
    for corner in CORNERS:
        setup, hold = slacks[(corner, "setup")], slacks[(corner, "hold")]
        text.append(f"{corner:8}{setup[0]:12.1f}{setup[1]:12.1f}{hold[0]:12.1f}{hold[1]:12.1f}"
                    f"{1000 * power[corner]:12.1f}")

    text += ["", f"{'corner':8}{'max slew':>12}{'max cap':>12}{'max fanout':>12}"]
    for name in CORNERS + ("design",):
        text.append(f"{name:8}" + "".join(f"{count:12d}" for count in electrical[name]))

    required = list(UNITS) + [f"g_tree[{tree}].{unit}" for tree in range(args.trees)
                              for unit in TREE_UNITS]
    units = required + sorted(set(checks["units"]) - set(required) - {"other"}) + ["other"]
    text += ["", f"{'unit':24}{'cells':>10}{'macros':>10}"]
    for unit in units:
        cells, macros = checks["units"].get(unit, (0, 0))
        text.append(f"{unit:24}{cells:10d}{macros:10d}")
    print("\n".join(text))
    if args.out:
        Path(args.out).write_text("\n".join(text) + "\n", encoding="utf-8")

    # Setup and hold at both corners, as the release requires
    misses = [f"{check} wns {slacks[(corner, check)][0]:.1f} ps at {corner}"
              for corner in CORNERS for check in ("setup", "hold")
              if slacks[(corner, check)][0] < 0]
    if drc:
        misses.append(f"{drc} DRC violations")
    # The libraries set no fanout limit, so only slew and load can be violated
    for index, kind in enumerate(ELECTRICAL[:2]):
        for corner in CORNERS:
            if electrical[corner][index]:
                misses.append(f"{electrical[corner][index]} {kind} violations at {corner}")
    if checks["unrouted"]:
        misses.append(f"{len(checks['unrouted'])} unrouted nets ({some_of(checks['unrouted'])})")
    if checks["port_misses"]:
        ports = [f"{port} {direction} {side}" for port, direction, side in checks["port_misses"]]
        misses.append(f"{len(ports)} missing port delays ({some_of(ports)})")
    if checks["unconstrained"]:
        misses.append(f"{len(checks['unconstrained'])} unconstrained endpoints "
                      f"({some_of(checks['unconstrained'])})")

    # The stated clock, in the specification, the final constraints, the final
    # timing and both sources
    periods = {"the specification": args.period, "6_final.sdc": period,
               "the final timing": checks["clocks"]["clk"]}
    periods.update(source_periods)
    if len({round(value, 3) for value in periods.values()}) != 1:
        misses.append("clock period " + ", ".join(f"{value:g} ps in {name}"
                                                  for name, value in periods.items()))

    empty = [unit for unit in required if checks["units"].get(unit, (0, 0))[0] == 0]
    if empty:
        misses.append(f"no cells in {', '.join(empty)}")
    if misses:
        print(f"FAIL pnr {args.build} ({', '.join(misses)})")
        return 1
    print(f"PASS pnr {args.build}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
