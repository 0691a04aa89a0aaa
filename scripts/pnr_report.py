#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : per-corner layout figures and pass criteria
# ============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(
    r"^corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")
RESET_LINE = re.compile(r"^reset (\S+) recovery_ws (\S+) removal_ws (\S+)$")
ROUTING_LINE = re.compile(r"^routing unrouted_nets (\d+)$")
PORT_DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s+\S+\s.*-(min|max)\s.*get_ports \{([^}]+)\}")
CLOCK_PORT = re.compile(r"^create_clock\s.*get_ports \{([^}]+)\}")
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} is not valid JSON: {error}") from error
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is not a number ({value!r})")
    return value


def parse_number(text, what):
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"{what} is not a number ({text!r})") from error


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------
def read_corners(path, corners):
    figures = {}
    unrouted = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        where = f"{path}:{number}"
        if match := CORNER_LINE.match(line):
            names = ("setup_ws", "setup_tns", "hold_ws", "hold_tns")
            entry = figures.setdefault(match.group(1), {})
            for name, text in zip(names, match.groups()[1:]):
                entry[name] = parse_number(text, f"{where} {name}")
        elif match := RESET_LINE.match(line):
            entry = figures.setdefault(match.group(1), {})
            for name, text in zip(("recovery_ws", "removal_ws"), match.groups()[1:]):
                entry[name] = parse_number(text, f"{where} {name} (no reset path timed)")
        elif match := ROUTING_LINE.match(line):
            unrouted = int(match.group(1))
        else:
            raise ReportError(f"{where}: cannot parse {line!r}")
    for corner in corners:
        entry = figures.get(corner)
        if entry is None:
            raise ReportError(f"{path} has no figures of corner {corner}")
        for name in ("setup_ws", "setup_tns", "hold_ws", "hold_tns", "recovery_ws", "removal_ws"):
            if name not in entry:
                raise ReportError(f"{path} has no {name} of corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path} has no unrouted net count")
    return figures, unrouted


def read_drc_count(report_path, metrics_path):
    reported = sum(1 for line in read_text(report_path).splitlines()
                   if line.startswith("violation type"))
    counted = read_metric(metrics_path, "detailedroute__route__drc_errors")
    if reported != counted:
        raise ReportError(f"{report_path} lists {reported} violations, "
                          f"{metrics_path} counts {counted}")
    return counted


def read_ports(netlist_path, top):
    ports = {}
    in_top = False
    for line in read_text(netlist_path).splitlines():
        if line.startswith("module "):
            in_top = line.split()[1].split("(")[0] == top
            continue
        if in_top and line.startswith("endmodule"):
            break
        if in_top and (match := PORT_DECLARATION.match(line)):
            direction, high, low, name = match.groups()
            if high is None:
                ports[name] = direction
            else:
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{netlist_path} declares no ports of {top}")
    return ports


def missing_port_delays(sdc_path, ports):
    clocks = set()
    delays = {}
    for line in read_text(sdc_path).splitlines():
        if match := CLOCK_PORT.match(line):
            clocks.add(match.group(1))
        elif match := PORT_DELAY.match(line):
            direction, kind, port = match.groups()
            delays.setdefault((direction, port), set()).add(kind)
    missing = []
    for port, direction in sorted(ports.items()):
        if port in clocks:
            continue
        if delays.get((direction, port), set()) != {"min", "max"}:
            missing.append(port)
    return missing


def exceptions_without_reason(sdc_path):
    lines = [line.strip() for line in read_text(sdc_path).splitlines()]
    bare = []
    for index, line in enumerate(lines):
        if line.split(" ")[0] not in EXCEPTIONS:
            continue

        # Comment block right above the command, rulers and titles aside
        reason = []
        row = index - 1
        while row >= 0 and lines[row].startswith("#"):
            text = lines[row].strip("#-= ")
            if text:
                reason.append(text)
            row -= 1
        if len(" ".join(reason).split()) < 4:
            bare.append(f"{sdc_path}:{index + 1}")
    return bare


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Per-corner figures of a finished layout")
    parser.add_argument("--flow-dir", type=Path, required=True)
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="uod_top")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--sdc", type=Path, required=True)
    args = parser.parse_args()

    def flow_file(kind, name):
        return args.flow_dir / kind / args.platform / args.design / args.variant / name

    failures = []
    try:
        cells = (read_metric(flow_file("logs", "6_report.json"),
                             "finish__design__instance__count__stdcell")
                 + read_metric(flow_file("logs", "6_report.json"),
                               "finish__design__instance__count__macros"))
        area = read_metric(flow_file("logs", "6_report.json"), "finish__design__instance__area")
        drc = read_drc_count(flow_file("reports", "5_route_drc.rpt"),
                             flow_file("logs", "5_2_route.json"))
        figures, unrouted = read_corners(flow_file("reports", "6_corners.rpt"), args.corners)
        ports = read_ports(flow_file("results", "6_final.v"), args.design)
        missing = missing_port_delays(flow_file("results", "6_final.sdc"), ports)
        bare = exceptions_without_reason(args.sdc)
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    # Table
    header = ("corner", "cells", "area um2", "setup WNS", "setup TNS", "hold WNS", "hold TNS",
              "recovery", "removal", "unrouted", "DRC")
    print(" ".join(f"{text:>10}" for text in header))
    for corner in args.corners:
        entry = figures[corner]
        row = (corner, f"{cells:,}", f"{area:,.1f}",
               f"{entry['setup_ws']:+.1f}", f"{entry['setup_tns']:.1f}",
               f"{entry['hold_ws']:+.1f}", f"{entry['hold_tns']:.1f}",
               f"{entry['recovery_ws']:+.1f}", f"{entry['removal_ws']:+.1f}",
               str(unrouted), str(drc))
        print(" ".join(f"{text:>10}" for text in row))
    print("slacks in ps, WNS as worst slack (positive where met)")

    # Pass criteria
    for corner in args.corners:
        entry = figures[corner]
        for name in ("setup_ws", "hold_ws", "recovery_ws", "removal_ws"):
            if entry[name] < 0:
                failures.append(f"{corner} {name} is {entry[name]} ps")
        for name in ("setup_tns", "hold_tns"):
            if entry[name] != 0:
                failures.append(f"{corner} {name} is {entry[name]} ps")
    if unrouted:
        failures.append(f"{unrouted} nets are not routed")
    if drc:
        failures.append(f"the router left {drc} DRC violations")
    if missing:
        failures.append(f"{len(missing)} ports lack a minimum or maximum delay "
                        f"({', '.join(missing[:5])})")
    for where in bare:
        failures.append(f"timing exception without a reason at {where}")

    for failure in failures:
        print(f"FAIL: {failure}", file=sys.stderr)
    print("layout PASSED" if not failures else "layout FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
