#!/usr/bin/env python3
"""Layout results: read the sign-off figures and the router's metrics, fail on any miss."""

import argparse
import json
import math
import os
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?(?:e[+-]?\d+)?"
SLACK_LINE = re.compile(
    rf"^slack (?P<corner>\S+) (?P<check>setup|hold) worst (?P<worst>{NUMBER}) total (?P<total>{NUMBER})$"
)
COUNT_LINE = re.compile(r"^(?P<name>wiring faults|unclocked register pins|unconstrained endpoints) (?P<count>\d+)$")
PERIOD_LINE = re.compile(rf"^clock period clk (?P<period>{NUMBER})$")
LATENCY_LINE = re.compile(
    rf"^clock latency (?P<corner>\S+) earliest (?P<earliest>{NUMBER}) latest (?P<latest>{NUMBER})$"
)
COUNTS = ("wiring faults", "unclocked register pins", "unconstrained endpoints")
# Slack of a check that no path reaches
UNTIMED_SLACK = 1e29

# Commands of the final SDC
SDC_CLOCK = re.compile(rf"^create_clock -name (?P<clock>\S+) -period (?P<period>{NUMBER})"
                       r"\s*(?:\[get_ports \{(?P<port>[^}]+)\}\])?\s*$")
SDC_UNCERTAINTY = re.compile(rf"^set_clock_uncertainty (?P<value>{NUMBER}) (?P<clock>\w+)$")
SDC_LATENCY = re.compile(rf"^set_clock_latency -source (?P<value>{NUMBER}) \[get_clocks \{{(?P<clock>\w+)\}}\]$")
SDC_DELAY = re.compile(
    rf"^set_(?P<side>input|output)_delay (?P<value>{NUMBER}) -clock \[get_clocks \{{(?P<clock>\S+)\}}\] "
    r"-(?P<bound>min|max)(?: -add_delay)? \[get_ports \{(?P<ports>[^}]+)\}\]$"
)
SDC_OTHER = ("current_design", "set_propagated_clock", "set_load", "set_driving_cell")
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis")

# Commands of the stated constraints, whose values may be variables or products
STATED_VARIABLE = re.compile(rf"^set (?P<name>\w+) (?P<value>{NUMBER})$")
STATED_CLOCK = re.compile(r"^create_clock -name (?P<clock>\w+) -period (?P<period>\S+)(?: \[get_ports (?P<port>\w+)\])?$")
STATED_UNCERTAINTY = re.compile(r"^set_clock_uncertainty (?P<value>\S+) \[get_clocks (?P<clock>\w+)\]$")
STATED_LATENCY = re.compile(r"^set_clock_latency -source (?P<value>\S+) \[get_clocks (?P<clock>\w+)\]$")
STATED_DELAY = re.compile(
    r"^set_(?P<side>input|output)_delay -clock (?P<clock>\w+) -(?P<bound>min|max) "
    r"(?P<value>\[expr \{[^}]*\}\]|\S+) \$\w+$"
)

DEF_PINS = re.compile(r"^PINS (?P<count>\d+) ;")
DEF_PIN = re.compile(r"^\s*- (?P<name>\S+) \+ NET .*\+ DIRECTION (?P<direction>\w+) \+ USE (?P<use>\w+)")
STATUS_LINE = re.compile(r"^exit (?P<code>\d+) seconds (?P<seconds>\d+)$")
VERDICT_LINE = re.compile(r"^Verdict\W+(?P<verdict>[A-Za-z_ ]+?)\s*(\(|$|:|,)", re.M)
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
INSTANCE = re.compile(r"\b(?P<module>\w+)\s*(?:#\s*\(|\w+\s*(?:\[[^\]]*\]\s*)?\()")
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
METRICS = {
    "router DRC violations": ("5_2_route.json", "detailedroute__route__drc_errors"),
    "router DRC not counted": ("5_2_route.json", "detailedroute__route__drc_errors_not_counted"),
    "antenna nets": ("5_2_route.json", "detailedroute__antenna__violating__nets"),
    "antenna pins": ("5_2_route.json", "detailedroute__antenna__violating__pins"),
    "max slew violations": ("6_report.json", "finish__timing__drv__max_slew"),
    "max cap violations": ("6_report.json", "finish__timing__drv__max_cap"),
    "max fanout violations": ("6_report.json", "finish__timing__drv__max_fanout"),
    "instances": ("6_report.json", "finish__design__instance__count"),
    "macros": ("6_report.json", "finish__design__instance__count__macros"),
    "cell area (um^2)": ("6_report.json", "finish__design__instance__area"),
}
# Fill and tap cells, left out of the cell count; a class with none has no key
FILLERS = ("finish__design__instance__count__class:fill_cell",
           "finish__design__instance__count__class:tap_cell")
# Figures that must be 0
ZERO_METRICS = ("router DRC violations", "router DRC not counted", "antenna nets", "antenna pins",
                "max slew violations", "max cap violations", "max fanout violations")
FLOW = "flow/{kind}/asap7/gt_tcqf/base"
SLOW, FAST = "WC", "BC"
COLUMNS = [("unit", 22), ("pins", 7), ("cells", 8), ("macros", 8), ("area", 8), ("routed", 8), ("drc", 6),
           ("antenna", 8), ("drv", 7), ("untimed", 8), ("setup", 9), ("hold", 8), ("tree slow", 11),
           ("tree fast", 11), ("equivalence", 14), ("minutes", 8)]


class ReportError(Exception):
    pass


# Parse the sign-off file line by line
def read_signoff(path, corners):
    signoff = {"slacks": {}, "latencies": {}, "counts": {}, "period": None}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}")
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        if match := SLACK_LINE.match(line):
            key = (match["corner"], match["check"])
            signoff["slacks"][key] = (float(match["worst"]), float(match["total"]))
        elif match := LATENCY_LINE.match(line):
            signoff["latencies"][match["corner"]] = (float(match["earliest"]), float(match["latest"]))
        elif match := COUNT_LINE.match(line):
            signoff["counts"][match["name"]] = int(match["count"])
        elif match := PERIOD_LINE.match(line):
            signoff["period"] = float(match["period"])
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in signoff["slacks"]:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
        if corner not in signoff["latencies"]:
            raise ReportError(f"{path}: no clock latency for corner {corner}")
    for name in COUNTS:
        if name not in signoff["counts"]:
            raise ReportError(f"{path}: no count of {name}")
    if signoff["period"] is None:
        raise ReportError(f"{path}: no period of clock clk")
    return signoff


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


# Evaluate a value of the stated constraints: a number, a variable or a product
def stated_value(text, variables):
    if match := re.fullmatch(r"\[expr \{(.+)\}\]", text):
        product = 1.0
        for factor in match[1].split("*"):
            product *= stated_value(factor.strip(), variables)
        return product
    if re.fullmatch(NUMBER, text):
        return float(text)
    if text.startswith("$") and text[1:] in variables:
        return variables[text[1:]]
    raise ReportError(f"cannot evaluate {text} in the stated constraints")


# Read the clocks and port delays that the constraints state
def read_stated(path):
    variables = {}
    stated = {"clock periods": {}, "clock ports": {}, "clock uncertainties": {},
              "source latencies": {}, "port delays": {}}
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}")
    for line in (line.strip() for line in lines):
        if match := STATED_VARIABLE.match(line):
            variables[match["name"]] = float(match["value"])
        elif match := STATED_CLOCK.match(line):
            stated["clock periods"][match["clock"]] = stated_value(match["period"], variables)
            stated["clock ports"][match["clock"]] = match["port"]
        elif match := STATED_UNCERTAINTY.match(line):
            stated["clock uncertainties"][match["clock"]] = stated_value(match["value"], variables)
        elif match := STATED_LATENCY.match(line):
            stated["source latencies"][match["clock"]] = stated_value(match["value"], variables)
        elif match := STATED_DELAY.match(line):
            key = (match["side"], match["bound"])
            stated["port delays"][key] = (match["clock"], stated_value(match["value"], variables))
    for name, values in stated.items():
        if not values:
            raise ReportError(f"{path}: no {name}")
    if len(stated["port delays"]) != 4 or "clk" not in stated["clock periods"]:
        raise ReportError(f"{path}: no clock clk or not all four port delays")
    return stated


# Compare the final SDC with the stated constraints, and list the ports that
# lack a minimum or a maximum delay
def check_constraints(def_path, sdc_path, stated):
    final = {"clock periods": {}, "clock ports": {}, "clock uncertainties": {}, "source latencies": {}}
    bounds = {}
    wrong = []
    exceptions = []
    misses = []
    try:
        sdc_lines = open(sdc_path).read().splitlines()
        def_lines = open(def_path).read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read the final layout: {error}")
    for number, line in enumerate(sdc_lines, 1):
        command = line.split()[0] if line.strip() else "#"
        if command.startswith("#"):
            continue
        if match := SDC_CLOCK.match(line):
            final["clock periods"][match["clock"]] = float(match["period"])
            final["clock ports"][match["clock"]] = match["port"]
        elif match := SDC_UNCERTAINTY.match(line):
            final["clock uncertainties"][match["clock"]] = float(match["value"])
        elif match := SDC_LATENCY.match(line):
            final["source latencies"][match["clock"]] = float(match["value"])
        elif match := SDC_DELAY.match(line):
            clock, value = stated["port delays"][(match["side"], match["bound"])]
            if match["clock"] != clock or abs(float(match["value"]) - value) > 1e-3:
                wrong.append(f"{match['side']} {match['bound']} {match['value']} on {match['clock']} "
                             f"at {match['ports']}")
            for port in match["ports"].replace("\\", "").split():
                bounds.setdefault(port, set()).add((match["side"], match["bound"]))
        elif command in EXCEPTIONS:
            exceptions.append(line)
        elif command not in SDC_OTHER:
            raise ReportError(f"{sdc_path}:{number}: unparsed line: {line}")
    for name, values in final.items():
        if {clock: stated_round(value) for clock, value in values.items()} != \
                {clock: stated_round(value) for clock, value in stated[name].items()}:
            misses.append(f"{name} {values} in the final SDC, stated {stated[name]}")
    if wrong:
        misses.append(f"{len(wrong)} port delays other than stated, first {wrong[0]}")
    if exceptions:
        misses.append(f"{len(exceptions)} timing exceptions in the final SDC, first {exceptions[0]}")

    # Check every pin of the final layout but the supplies and the clock
    declared = None
    ports = []
    for line in def_lines:
        if match := DEF_PINS.match(line):
            declared = int(match["count"])
        elif match := DEF_PIN.match(line):
            ports.append(match)
    if not ports or len(ports) != declared:
        raise ReportError(f"{def_path}: {len(ports)} pins read of {declared}")
    signals = [port for port in ports if port["use"] not in ("POWER", "GROUND")]
    clock_ports = set(final["clock ports"].values())
    lacking = []
    for port in signals:
        name = port["name"].replace("\\", "")
        if name in clock_ports:
            continue
        side = {"INPUT": "input", "OUTPUT": "output"}.get(port["direction"], "both")
        wanted = {(side, "min"), (side, "max")}
        if side == "both" or not wanted <= bounds.get(name, set()):
            lacking.append(name)
    if lacking:
        misses.insert(0, f"{len(lacking)} ports without a minimum and a maximum delay, first {lacking[0]}")
    return len(signals), len(lacking), misses


# Round a value of the constraints, which the final SDC writes to 4 places
def stated_round(value):
    return round(value, 3) if isinstance(value, float) else value


# List the misses of one layout
def misses_of(signoff, figures, stated, constraint_misses):
    misses = list(constraint_misses)
    for (corner, check), (worst, _) in sorted(signoff["slacks"].items()):
        # Take the sign, because a report rounded to -0.000 still misses
        if math.copysign(1, worst) < 0:
            misses.append(f"{check} slack {worst} ps at corner {corner}")
        elif worst >= UNTIMED_SLACK:
            misses.append(f"{check} slack {worst} ps at corner {corner}, so no path is timed")
    for name, count in signoff["counts"].items():
        if count:
            misses.append(f"{count} {name}")
    if stated_round(signoff["period"]) != stated_round(stated["clock periods"]["clk"]):
        misses.append(f"clock clk timed at {signoff['period']} ps, stated {stated['clock periods']['clk']}")
    for name in ZERO_METRICS:
        if figures[name] != 0:
            misses.append(f"{figures[name]} {name}")
    return misses


def check_one(args):
    print("-- reading layout results")
    stated = read_stated(args.sdc)
    signoff = read_signoff(f"{args.reports}/6_signoff.rpt", args.corners)
    figures = read_metrics(args.logs)
    pins, lacking, constraint_misses = check_constraints(
        f"{args.results}/6_final.def", f"{args.results}/6_final.sdc", stated)

    # Print the figures and collect the misses
    print(f"{'check':<28}{'worst (ps)':>14}{'total (ps)':>14}")
    for (corner, check), (worst, total) in sorted(signoff["slacks"].items()):
        print(f"{check + ' slack, ' + corner:<28}{worst:>14.1f}{total:>14.1f}")
    print(f"{'clock tree delay':<28}{'earliest (ps)':>14}{'latest (ps)':>14}")
    for corner, (earliest, latest) in sorted(signoff["latencies"].items()):
        print(f"{'  corner ' + corner:<28}{earliest:>14.1f}{latest:>14.1f}")
    print(f"{'clock clk period (ps)':<28}{signoff['period']:>14.1f}")
    for name, count in signoff["counts"].items():
        print(f"{name:<28}{count:>14}")
    for name, value in figures.items():
        print(f"{name:<28}{value:>14}")
    print(f"{'pins':<28}{pins:>14}")
    print(f"{'ports lacking min or max':<28}{lacking:>14}")
    print(f"{'constraint misses':<28}{len(constraint_misses):>14}")
    misses = misses_of(signoff, figures, stated, constraint_misses)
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
def unit_row(folder, unit, stated):
    row = {name: "-" for name, _ in COLUMNS}
    row["unit"] = unit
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
        signoff = read_signoff(f"{unit_folder}/{FLOW.format(kind='reports')}/6_signoff.rpt", [SLOW, FAST])
        results = f"{unit_folder}/{FLOW.format(kind='results')}"
        pins, _, constraint_misses = check_constraints(
            f"{results}/6_final.def", f"{results}/6_final.sdc", stated)
    except ReportError as error:
        row["drc"] = route_faults(unit_folder)
        return row, f"flow did not finish: {error}"
    counts = signoff["counts"]
    row.update(pins=f"{pins}", cells=f"{figures['cells']}", macros=f"{figures['macros']}",
               area=f"{figures['cell area (um^2)']:.0f}",
               routed="yes" if counts["wiring faults"] == 0 else f"{counts['wiring faults']} open",
               drc="{}/{}".format(*(figures[name] for name in ZERO_METRICS[:2])),
               antenna="{}/{}".format(*(figures[name] for name in ZERO_METRICS[2:4])),
               drv="{}/{}/{}".format(*(figures[name] for name in ZERO_METRICS[4:])),
               untimed="{}/{}".format(*(counts[name] for name in COUNTS[1:])),
               setup=f"{signoff['slacks'][(SLOW, 'setup')][0]:.1f}",
               hold=f"{signoff['slacks'][(FAST, 'hold')][0]:.1f}")
    for name, corner in (("tree slow", SLOW), ("tree fast", FAST)):
        row[name] = "{:.0f}-{:.0f}".format(*signoff["latencies"][corner])
    row["equivalence"] = read_verdict(f"{unit_folder}/equivalence/check.log")
    misses = misses_of(signoff, figures, stated, constraint_misses)
    if row["equivalence"] != "EQUIVALENT":
        misses.append(f"equivalence {row['equivalence']}")
    if match["code"] != "0" and not misses:
        misses.append(f"layout run exited with {match['code']}")
    return row, ", ".join(misses)


# Find the modules that the top instantiates and the unit list lacks
def units_missing(top_path, list_path):
    modules = set()
    for folder, _, files in os.walk(f"{ROOT}/rtl"):
        for name in files:
            if name.endswith(".sv"):
                modules.update(MODULE.findall(open(f"{folder}/{name}").read()))
    try:
        top = re.sub(r"//[^\n]*|/\*.*?\*/", "", open(top_path).read(), flags=re.S)
        listed = {line.strip() for line in open(list_path) if line.strip() and not line.startswith("#")}
    except OSError as error:
        raise ReportError(f"cannot read the unit list or the top: {error}")
    top_name = os.path.basename(top_path).removesuffix(".sv")
    units = {match["module"] for match in INSTANCE.finditer(top)} & (modules - {top_name})
    if not units:
        raise ReportError(f"{top_path}: no module instances found")
    return sorted(units - listed)


def check_units(args):
    stated = read_stated(args.sdc)
    print(f"-- layout of {len(args.units)} units in {args.folder}")
    print("".join(f"{name:<{width}}" for name, width in COLUMNS) + "result")
    failures = 0
    for unit in args.units:
        row, problem = unit_row(args.folder, unit, stated)
        failures += bool(problem)
        print("".join(f"{row[name]:<{width}}" for name, width in COLUMNS)
              + (problem or "passed"))
    print(f"setup is the worst slack at {SLOW}, hold at {FAST}, both in ps; area in um^2")
    print("tree is the clock's insertion delay at the earliest and latest register, in ps")
    print("drc is the router's DRC violations counted/not counted, antenna its violating nets/pins,")
    print("drv the max slew/capacitance/fanout violations, untimed the unclocked register pins/unconstrained endpoints")
    missing = units_missing(args.top, args.unit_list)
    if missing:
        print(f"instantiated in {args.top} but not in {args.unit_list}: {' '.join(missing)}")
        raise ReportError(f"{len(missing)} units of the top are not laid out")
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
    parser.add_argument("--sdc", default=f"{ROOT}/syn/gt_tcqf.sdc", help="stated constraints")
    parser.add_argument("--top", default=f"{ROOT}/rtl/top/gt_tcqf_top.sv", help="top whose units must be listed")
    parser.add_argument("--unit-list", default=f"{ROOT}/syn/units.list", help="list of the units laid out")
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
