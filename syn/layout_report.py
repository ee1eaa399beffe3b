#!/usr/bin/env python3
"""Layout results: read the sign-off figures and the router's metrics, fail on any miss."""

import argparse
import json
import re
import sys

SLACK_LINE = re.compile(
    r"^slack (?P<corner>\S+) (?P<check>setup|hold) worst (?P<worst>-?\d+(\.\d+)?) "
    r"total (?P<total>-?\d+(\.\d+)?)$"
)
WIRING_LINE = re.compile(r"^wiring faults (?P<faults>\d+)$")
LATENCY_LINE = re.compile(
    r"^clock latency (?P<corner>\S+) earliest (?P<earliest>-?\d+(\.\d+)?) "
    r"latest (?P<latest>-?\d+(\.\d+)?)$"
)
DELAY_LINE = re.compile(
    r"^set_(?P<side>input|output)_delay \S+ -clock \[get_clocks \{\S+\}\] -(?P<bound>min|max)"
    r"(?: -add_delay)? \[get_ports \{(?P<ports>[^}]+)\}\]$"
)
CLOCK_LINE = re.compile(r"^create_clock .*\[get_ports \{(?P<ports>[^}]+)\}\]")
DEF_PIN = re.compile(r"^\s*- (?P<name>\S+) \+ NET .*\+ DIRECTION (?P<direction>\w+) \+ USE (?P<use>\w+)")
STATUS_LINE = re.compile(r"^exit (?P<code>\d+) seconds (?P<seconds>\d+)$")
VERDICT_LINE = re.compile(r"Verdict\W+(?P<verdict>[A-Za-z_ ]+?)\s*(\(|$|:|,)")
METRICS = {
    "router DRC violations": ("5_2_route.json", "detailedroute__route__drc_errors"),
    "instances": ("6_report.json", "finish__design__instance__count"),
    "macros": ("6_report.json", "finish__design__instance__count__macros"),
    "cell area (um^2)": ("6_report.json", "finish__design__instance__area"),
}
# Fill and tap cells, left out of the cell count; a class with none has no key
FILLERS = ("finish__design__instance__count__class:fill_cell",
           "finish__design__instance__count__class:tap_cell")
FLOW = "flow/{kind}/asap7/gt_tcqf/base"
SLOW, FAST = "WC", "BC"


class ReportError(Exception):
    pass


# Parse the sign-off file line by line
def read_signoff(path, corners):
    slacks = {}
    latencies = {}
    faults = None
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}")
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        if match := SLACK_LINE.match(line):
            key = (match["corner"], match["check"])
            slacks[key] = (float(match["worst"]), float(match["total"]))
        elif match := LATENCY_LINE.match(line):
            latencies[match["corner"]] = (float(match["earliest"]), float(match["latest"]))
        elif match := WIRING_LINE.match(line):
            faults = int(match["faults"])
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
        if corner not in latencies:
            raise ReportError(f"{path}: no clock latency for corner {corner}")
    if faults is None:
        raise ReportError(f"{path}: no wiring fault count")
    return slacks, latencies, faults


# Take single figures from the flow's metrics files
def read_metrics(logs):
    figures = {}
    fillers = 0
    for name, (file_name, key) in METRICS.items():
        path = f"{logs}/{file_name}"
        try:
            metrics = json.load(open(path))
        except (OSError, ValueError) as error:
            raise ReportError(f"cannot read {path}: {error}")
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        figures[name] = metrics[key]
        if file_name == "6_report.json":
            fillers = sum(metrics.get(filler, 0) for filler in FILLERS)
    figures["cells"] = figures.pop("instances") - fillers
    return figures


# Find the ports that lack a minimum or a maximum delay in the final SDC
def read_port_delays(def_path, sdc_path):
    bounds = {}
    clocks = set()
    try:
        sdc_lines = open(sdc_path).read().splitlines()
        def_lines = open(def_path).read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read the final layout: {error}")
    for number, line in enumerate(sdc_lines, 1):
        if match := CLOCK_LINE.match(line):
            clocks.update(match["ports"].replace("\\", "").split())
        elif line.startswith(("set_input_delay", "set_output_delay")):
            if not (match := DELAY_LINE.match(line)):
                raise ReportError(f"{sdc_path}:{number}: unparsed line: {line}")
            for port in match["ports"].replace("\\", "").split():
                bounds.setdefault(port, set()).add((match["side"], match["bound"]))
    ports = [match for line in def_lines if (match := DEF_PIN.match(line))]
    if not ports:
        raise ReportError(f"{def_path}: no pins")
    signals = [port for port in ports if port["use"] in ("SIGNAL", "CLOCK")]
    lacking = []
    for port in signals:
        name = port["name"].replace("\\", "")
        if name in clocks:
            continue
        side = {"INPUT": "input", "OUTPUT": "output"}.get(port["direction"], "both")
        wanted = {(side, "min"), (side, "max")}
        if side == "both" or not wanted <= bounds.get(name, set()):
            lacking.append(name)
    return len(signals), lacking


# List the misses of one layout
def misses_of(slacks, faults, figures, lacking=()):
    misses = []
    if lacking:
        misses.append(f"{len(lacking)} ports without a minimum and a maximum delay, "
                      f"first {lacking[0]}")
    for (corner, check), (worst, _) in sorted(slacks.items()):
        if worst < 0:
            misses.append(f"{check} slack {worst} ps at corner {corner}")
    if faults:
        misses.append(f"{faults} wiring faults")
    if figures["router DRC violations"] != 0:
        misses.append(f"{figures['router DRC violations']} router DRC violations")
    return misses


def check_one(args):
    print("-- reading layout results")
    slacks, latencies, faults = read_signoff(f"{args.reports}/6_signoff.rpt", args.corners)
    figures = read_metrics(args.logs)
    pins, lacking = read_port_delays(f"{args.results}/6_final.def", f"{args.results}/6_final.sdc")

    # Print the figures and collect the misses
    print(f"{'check':<28}{'worst (ps)':>14}{'total (ps)':>14}")
    for (corner, check), (worst, total) in sorted(slacks.items()):
        print(f"{check + ' slack, ' + corner:<28}{worst:>14.1f}{total:>14.1f}")
    print(f"{'clock tree delay':<28}{'earliest (ps)':>14}{'latest (ps)':>14}")
    for corner, (earliest, latest) in sorted(latencies.items()):
        print(f"{'  corner ' + corner:<28}{earliest:>14.1f}{latest:>14.1f}")
    print(f"{'open wiring faults':<28}{faults:>14}")
    for name, value in figures.items():
        print(f"{name:<28}{value:>14}")
    print(f"{'pins':<28}{pins:>14}")
    print(f"{'ports lacking min or max':<28}{len(lacking):>14}")
    misses = misses_of(slacks, faults, figures, lacking)
    if misses:
        raise ReportError("layout checks failed: " + ", ".join(misses))
    print("layout checks passed")


# Read the verdict of the equivalence proof
def read_verdict(path):
    try:
        text = open(path).read()
    except OSError:
        return "not run"
    verdicts = [match["verdict"].strip() for match in VERDICT_LINE.finditer(text)]
    if not verdicts:
        return "no verdict"
    return verdicts[-1]


# Take the router's fault count of a layout that stopped after routing
def route_faults(unit_folder):
    path = f"{unit_folder}/{FLOW.format(kind='logs')}/5_2_route.json"
    try:
        return f"{json.load(open(path))[METRICS['router DRC violations'][1]]}"
    except (OSError, ValueError, KeyError):
        return "-"


# Gather one unit's row, with the reason when it failed
def unit_row(folder, unit):
    row = {"unit": unit, "pins": "-", "cells": "-", "macros": "-", "area": "-", "routed": "-", "drc": "-",
           "setup": "-", "hold": "-", "tree slow": "-", "tree fast": "-", "equivalence": "-", "minutes": "-"}
    try:
        status = open(f"{folder}/{unit}.status").read().strip()
    except OSError:
        return row, "not run"
    if not (match := STATUS_LINE.match(status)):
        return row, f"{folder}/{unit}.status: unparsed line: {status}"
    row["minutes"] = f"{int(match['seconds']) / 60:.0f}"
    unit_folder = f"{folder}/{unit}"
    try:
        figures = read_metrics(f"{unit_folder}/{FLOW.format(kind='logs')}")
        slacks, latencies, faults = read_signoff(
            f"{unit_folder}/{FLOW.format(kind='reports')}/6_signoff.rpt", [SLOW, FAST])
        results = f"{unit_folder}/{FLOW.format(kind='results')}"
        pins, lacking = read_port_delays(f"{results}/6_final.def", f"{results}/6_final.sdc")
    except ReportError as error:
        row["drc"] = route_faults(unit_folder)
        return row, f"flow did not finish: {error}"
    row.update(pins=f"{pins}", cells=f"{figures['cells']}", macros=f"{figures['macros']}", area=f"{figures['cell area (um^2)']:.0f}",
               routed="yes" if faults == 0 else f"{faults} open",
               drc=f"{figures['router DRC violations']}",
               setup=f"{slacks[(SLOW, 'setup')][0]:.1f}", hold=f"{slacks[(FAST, 'hold')][0]:.1f}")
    for name, corner in (("tree slow", SLOW), ("tree fast", FAST)):
        row[name] = "{:.0f}-{:.0f}".format(*latencies[corner])
    row["equivalence"] = read_verdict(f"{unit_folder}/equivalence/check.log")
    misses = misses_of(slacks, faults, figures, lacking)
    if row["equivalence"] != "EQUIVALENT":
        misses.append(f"equivalence {row['equivalence']}")
    if match["code"] != "0" and not misses:
        misses.append(f"layout run exited with {match['code']}")
    return row, ", ".join(misses)


def check_units(args):
    columns = [("unit", 22), ("pins", 7), ("cells", 8), ("macros", 8), ("area", 8), ("routed", 8), ("drc", 5),
               ("setup", 9), ("hold", 8), ("tree slow", 11), ("tree fast", 11), ("equivalence", 14),
               ("minutes", 8)]
    print(f"-- layout of {len(args.units)} units in {args.folder}")
    print("".join(f"{name:<{width}}" for name, width in columns) + "result")
    failures = 0
    for unit in args.units:
        row, problem = unit_row(args.folder, unit)
        failures += bool(problem)
        print("".join(f"{row[name]:<{width}}" for name, width in columns)
              + (problem or "passed"))
    print(f"setup is the worst slack at {SLOW}, hold at {FAST}, both in ps; area in um^2")
    print("tree is the clock's insertion delay at the earliest and latest register, in ps")
    if failures:
        raise ReportError(f"{failures} of {len(args.units)} units failed")
    print("every unit passed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", help="folder of the final reports")
    parser.add_argument("--logs", help="folder of the metrics files")
    parser.add_argument("--results", help="folder of the final layout and SDC")
    parser.add_argument("--corners", nargs="+", help="corners to check")
    parser.add_argument("--folder", help="folder of the unit layouts, for the unit table")
    parser.add_argument("--units", nargs="+", help="units to list in the table")
    args = parser.parse_args()
    try:
        if args.units:
            if not args.folder:
                parser.error("--units needs --folder")
            check_units(args)
        else:
            if not (args.reports and args.logs and args.results and args.corners):
                parser.error("give --reports, --logs, --results and --corners, "
                             "or --folder and --units")
            check_one(args)
    except ReportError as error:
        print(f"layout report: {error}")
        sys.exit(1)


if __name__ == "__main__":
    main()
