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
METRICS = {
    "router DRC violations": ("5_2_route.json", "detailedroute__route__drc_errors"),
    "cells": ("6_report.json", "finish__design__instance__count"),
    "cell area (um^2)": ("6_report.json", "finish__design__instance__area"),
}


def fail(message):
    print(f"layout report: {message}")
    sys.exit(1)


# Parse the sign-off file line by line
def read_signoff(path, corners):
    slacks = {}
    faults = None
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        if match := SLACK_LINE.match(line):
            key = (match["corner"], match["check"])
            slacks[key] = (float(match["worst"]), float(match["total"]))
        elif match := WIRING_LINE.match(line):
            faults = int(match["faults"])
        else:
            fail(f"{path}:{number}: unparsed line: {line}")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                fail(f"{path}: no {check} slack for corner {corner}")
    if faults is None:
        fail(f"{path}: no wiring fault count")
    return slacks, faults


# Take single figures from the flow's metrics files
def read_metrics(logs):
    figures = {}
    for name, (file_name, key) in METRICS.items():
        path = f"{logs}/{file_name}"
        try:
            metrics = json.load(open(path))
        except (OSError, ValueError) as error:
            fail(f"cannot read {path}: {error}")
        if key not in metrics:
            fail(f"{path}: no {key}")
        figures[name] = metrics[key]
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, help="folder of the final reports")
    parser.add_argument("--logs", required=True, help="folder of the metrics files")
    parser.add_argument("--corners", nargs="+", required=True, help="corners to check")
    args = parser.parse_args()

    print("-- reading layout results")
    slacks, faults = read_signoff(f"{args.reports}/6_signoff.rpt", args.corners)
    figures = read_metrics(args.logs)

    # Print the table and collect the misses
    misses = []
    print(f"{'check':<28}{'worst (ps)':>14}{'total (ps)':>14}")
    for (corner, check), (worst, total) in sorted(slacks.items()):
        print(f"{check + ' slack, ' + corner:<28}{worst:>14.1f}{total:>14.1f}")
        if worst < 0:
            misses.append(f"{check} slack {worst} ps at corner {corner}")
    print(f"{'open wiring faults':<28}{faults:>14}")
    if faults:
        misses.append(f"{faults} wiring faults")
    for name, value in figures.items():
        print(f"{name:<28}{value:>14}")
    if figures["router DRC violations"] != 0:
        misses.append(f"{figures['router DRC violations']} router DRC violations")

    if misses:
        fail("layout checks failed: " + ", ".join(misses))
    print("layout checks passed")


if __name__ == "__main__":
    main()
