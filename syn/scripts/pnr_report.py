#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : place-and-route results of every unit
# =============================================================================
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_SETS = ("all", "inputs", "outputs")
STEPS = (
    "1_2_yosys", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
    "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
    "5_3_fillcell", "6_1_fill", "6_report",
)
METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
    "die": "finish__design__die__area",
    "slew": "finish__timing__drv__max_slew",
    "capacitance": "finish__timing__drv__max_cap",
    "fanout": "finish__timing__drv__max_fanout",
}
ELECTRICAL = ("slew", "capacitance", "fanout")
SLACK_LINE = re.compile(r"SLACK (\w+) (\w+) (\w+) (none|-?\d+(?:\.\d+)?)")
NETS_LINE = re.compile(r"NETS routed (\d+) total (\d+)")
DELAY_LINE = re.compile(
    r"set_(input|output)_delay -?[\d.]+ -clock \[get_clocks \{clk\}\] -(min|max) -add_delay "
    r"(?:-reference_pin \[get_pins \{\S+\}\] )?\[get_ports \{(\S+)\}\]")
PORT_LINE = re.compile(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;")
DRC_LINE = re.compile(r"violation type: .+")
DRC_DETAIL = re.compile(r"\s+(srcs:|bbox =|congestion information:|comment:).*")


class ReportError(Exception):
    pass


def step_reached(logs, results):
    done = [step for step in STEPS if (logs / f"{step}.log").is_file()]
    running = [step for step in STEPS if (logs / f"{step}.tmp.log").is_file()]
    if running:
        return f"in {running[-1]}, not finished"
    if not done:
        return "not started"

    # A step that failed leaves its log but no database
    last = done[-1]
    output = results / (f"{last}.v" if last == "1_2_yosys" else f"{last}.odb")
    if last != "6_report" and not output.is_file():
        return f"stopped in {last}"
    return f"stopped after {last}"


def read_metrics(logs):
    path = logs / "6_report.json"
    try:
        metrics = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"{path}: {error}") from None
    figures = {}
    for name, key in METRICS.items():
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        figures[name] = float(metrics[key])
    return figures


def read_corners(reports):
    path = reports / "6_corners.rpt"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    slacks = {}
    nets = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SLACK_LINE.fullmatch(line)
        if match:
            corner, check, paths, value = match.groups()
            slacks[(corner, check, paths)] = None if value == "none" else float(value)
            continue
        match = NETS_LINE.fullmatch(line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for key in ((c, k, p) for c in CORNERS for k in CHECKS for p in PATH_SETS):
        if key not in slacks:
            raise ReportError(f"{path}: no {' '.join(key)} slack")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    return slacks, nets


def read_drc(logs, reports):
    path = reports / "5_route_drc.rpt"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_LINE.fullmatch(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.fullmatch(line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")

    # The router's own count must agree with its report
    metrics_path = logs / "5_2_route.json"
    try:
        routed = json.loads(metrics_path.read_text())["detailedroute__route__drc_errors"]
    except (OSError, ValueError, KeyError) as error:
        raise ReportError(f"{metrics_path}: {error}") from None
    if int(routed) != count:
        raise ReportError(f"{path} lists {count} violations, the router counted {routed}")
    return count


def read_ports(results):
    path = results / "6_final.v"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    ports = {}
    for line in path.read_text().splitlines():
        if line.startswith((" wire", "wire")):
            break
        match = PORT_LINE.fullmatch(line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        if high is None:
            ports[name] = direction
            continue
        for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
            ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{path}: no ports found")
    return ports


def unconstrained_ports(results, ports):
    path = results / "6_1_fill.sdc"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    delays = set()
    for line in path.read_text().splitlines():
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = DELAY_LINE.fullmatch(line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line}'")
            delays.add(match.groups())
    missing = []
    for port, direction in sorted(ports.items()):
        if port == "clk":
            continue
        for bound in ("min", "max"):
            if (direction, bound, port) not in delays:
                missing.append(f"{port} {bound}")
    return missing


def unit_result(build, unit):
    base = build / unit
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    results = base / "results" / "asap7" / unit / "base"
    row = {"unit": unit, "step": step_reached(logs, results)}
    failures = []
    try:
        row.update(read_metrics(logs))
        slacks, nets = read_corners(reports)
        row["slacks"] = slacks
        row["nets"] = nets
        row["drc"] = read_drc(logs, reports)
        missing = unconstrained_ports(results, read_ports(results))
    except ReportError as error:
        row["error"] = str(error)
        failures.append(str(error))
        return row, failures
    for key, value in sorted(slacks.items()):
        if value is None:
            failures.append(f"no {' '.join(key)} path")
        elif value < 0:
            failures.append(f"negative {' '.join(key)} slack {value}")
    for check in ELECTRICAL:
        if row[check]:
            failures.append(f"{row[check]:.0f} max {check} violations")
    if nets[0] != nets[1]:
        failures.append(f"{nets[1] - nets[0]} unrouted nets")
    if row["drc"]:
        failures.append(f"{row['drc']} router DRC violations")
    for port in missing:
        failures.append(f"no port delay on {port}")
    return row, failures


def format_row(row):
    if "error" in row:
        return f"{row['unit']:<16}  {row['step']}"
    slacks = row["slacks"]
    figures = [f"{slacks[(corner, check, 'all')]:9,.1f}" for corner in CORNERS for check in CHECKS]
    return (f"{row['unit']:<16}  {row['cells']:8,.0f}  {row['macros']:6.0f}  {row['area']:10,.1f}  "
            f"{row['die']:10,.1f}  {'  '.join(figures)}  {row['drc']:5d}  "
            f"{row['nets'][0]:,}/{row['nets'][1]:,}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    print(f"{'Unit':<16}  {'Cells':>8}  {'Macros':>6}  {'Area um2':>10}  {'Die um2':>10}  "
          f"{'WC setup':>9}  {'WC hold':>9}  {'BC setup':>9}  {'BC hold':>9}  {'DRC':>5}  "
          f"Routed nets")
    status = 0
    messages = []
    for unit in arguments.units:
        row, failures = unit_result(arguments.build, unit)
        print(format_row(row))
        if failures:
            status = 1
            messages += [f"FAIL {unit}: {failure}" for failure in failures]
    print()
    for message in messages:
        print(message)
    print("PASS" if status == 0 else "FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
