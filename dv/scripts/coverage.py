#!/usr/bin/env python3
"""RTL line, branch and cover-point coverage under Verilator

  coverage.py [--out DIR] [--jobs N] [--timeout S] [TEST..]

Builds each file list and top module of the coverage test list, or of the
named tests, once with coverage, runs the tests of each build as soon as it is
ready, merges their data and reports the line and branch coverage of rtl/
(checkers left out) per unit folder and in total. Exits 1 when a total is
under the minimum, when a cover point is missed on a run of the whole list,
or when a test does not build, run or pass.
"""

import argparse
import fnmatch
import glob
import os
import re
import resource
import subprocess
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import CPU_SECONDS, read_table, run_one  # noqa: E402

MINIMUM = 90.0
HERE = os.path.dirname(os.path.abspath(__file__))
FLIST = [sys.executable, os.path.join(HERE, "flist.py")]
HOOK = os.path.join(HERE, "coverage_hook.sh")
SHIPPED_LISTS = ["rtl/gt_tcqf.f", "rtl/gt_tcqf_mpls.f"]
# Modules are not inlined, so that every instance of a unit shares its code,
# and wide words are not expanded, which leaves about a third less C++ to
# compile for the full top level. The C++ files are joined into groups,
# because each file spends about a second loading the precompiled header.
VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
             "--x-assign", "unique", "--x-initial", "unique",
             "--coverage-line", "--coverage-user", "-fno-inline", "-fno-expand",
             "--output-groups", "12"]
# The model is compiled at -O1, which builds in about half the time of the
# default -Os and runs the tests nearly as fast. A large testbench file is
# compiled like the slow files, at -O0 with their precompiled header,
# because the register testbench's test sequence becomes one coroutine that
# took gcc about 400 s at -O1 and 42 s at -O0, while its tests ran about 8 %
# slower. A small testbench stays at -O1, because the unit tests spend most
# of their time in it. The testbench's files are started first, since one of
# them is the longest single compile. Its settings need override, because
# the command line's OPT_FAST wins over a target's own, and private, so that
# the fast header it depends on is still built at -O1.
TESTBENCH_O0_BYTES = 2_000_000
MAKE_OPTIONS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW="]
TESTBENCH_MAKEFILE = ("{objects}: override private OPT_FAST = $(OPT_SLOW)\n"
                      "{objects}: override private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n"
                      "{objects}: $(VK_PCH_H).slow.gch\n")
COVER_FILES = ["dv/coverage/gt_tb_cover.sv", "rtl/checkers/*.sv"]
PASSED = re.compile(r"^TEST PASSED checks=[1-9]", re.M)
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
UNCOVERED_SHOWN = 20
# Processor seconds of each build folder's steps
BUILD_CPU = {}


def say(text=""):
    print(text)
    sys.stdout.flush()


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/checkers/")


def build_key(filelist, top):
    return filelist.replace("/", "_").replace(".", "_") + "__" + top


def build_one(filelist, top, duts, directory, compile_jobs=1):
    """Verilate one file list and top module with coverage"""
    os.makedirs(directory, exist_ok=True)
    log_path = os.path.join(directory, "build.log")
    binary = os.path.join(directory, "obj", "V" + top)
    stamp = os.path.join(directory, "options")
    options = " ".join(VERILATOR + MAKE_OPTIONS + [TESTBENCH_MAKEFILE, str(TESTBENCH_O0_BYTES)])
    start = time.monotonic()

    # Keep a build whose options are the same and that is newer than its sources
    sources_now = subprocess.run(FLIST + ["sources", filelist], capture_output=True,
                                 text=True).stdout.split()
    sources_now += subprocess.run(FLIST + ["models", filelist], capture_output=True,
                                  text=True).stdout.split()
    if os.path.exists(binary) and os.path.exists(stamp) and open(stamp).read() == options:
        built = os.path.getmtime(binary)
        if all(os.path.getmtime(p) < built for p in sources_now + [filelist]):
            return True, "kept", time.monotonic() - start
    for path in (binary, stamp):
        if os.path.exists(path):
            os.remove(path)
    with open(log_path, "w") as log:
        def step(command):
            log.write("$ " + " ".join(command) + "\n")
            log.flush()
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            BUILD_CPU[directory] = BUILD_CPU.get(directory, 0.0) + usage.ru_utime + usage.ru_stime
            return process.returncode == 0

        # Check the list and that it defines every unit under test
        if not step(FLIST + ["check", filelist]):
            return False, "file list incomplete", time.monotonic() - start
        modules = subprocess.run(FLIST + ["modules", filelist], capture_output=True,
                                 text=True).stdout.split()
        missing = sorted(set(duts + [top]) - set(modules))
        if missing:
            log.write(f"no module {' '.join(missing)} in {filelist}\n")
            return False, f"no module {' '.join(missing)}", time.monotonic() - start

        # Compile C models apart so that they keep C linkage
        models = subprocess.run(FLIST + ["models", filelist], capture_output=True,
                                text=True).stdout.split()
        objects = []
        for model in models:
            obj = os.path.abspath(os.path.join(directory, os.path.basename(model) + ".o"))
            if not step(["gcc", "-O2", "-c", model, "-o", obj]):
                return False, f"C model {model} does not compile", time.monotonic() - start
            objects.append(obj)

        # Verilate
        sources = os.path.join(directory, "sources.f")
        obj = os.path.join(directory, "obj")
        if not step(FLIST + ["split", filelist, sources]):
            return False, "file list split failed", time.monotonic() - start
        command = VERILATOR + ["-f", sources] + objects + ["--top-module", top, "-Mdir", obj]
        if not step(command):
            return False, "Verilator front end failed", time.monotonic() - start
        verilated = time.monotonic()

        # Compile the C++ model, the testbench's own files first
        with open(os.path.join(obj, f"V{top}_classes.mk")) as handle:
            classes = handle.read().split()
        first = [f"{name}.o" for name in classes if re.fullmatch(rf"V{top}_{top}__\d+", name)]
        large = [name for name in first
                 if os.path.getsize(os.path.join(obj, name[:-2] + ".cpp")) > TESTBENCH_O0_BYTES]
        extra = os.path.join(directory, "testbench.mk")
        with open(extra, "w") as handle:
            if large:
                handle.write(TESTBENCH_MAKEFILE.format(objects=" ".join(large)))
        command = ["make", "-C", obj, "-f", f"V{top}.mk", "-f", os.path.abspath(extra),
                   "-j", str(compile_jobs)] + MAKE_OPTIONS + first + [f"V{top}"]
        if not step(command) or not os.path.exists(binary):
            return False, "C++ compile failed", time.monotonic() - start
        log.write(f"front end {verilated - start:.0f} s, C++ compile "
                  f"{time.monotonic() - verilated:.0f} s\n")
    with open(stamp, "w") as handle:
        handle.write(options)
    return True, "built", time.monotonic() - start


def parse_points(path):
    """Read a coverage data file into (fields, count) pairs"""
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = POINT.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: cannot parse coverage line")
            fields = {}
            for part in match.group(1).split("\x01"):
                if "\x02" in part:
                    name, value = part.split("\x02", 1)
                    fields[name] = value
            if "f" not in fields or "l" not in fields:
                raise ValueError(f"{path}:{number}: coverage point without file or line")
            fields["f"] = os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else \
                os.path.normpath(fields["f"])
            points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    """Source lines a point stands for"""
    lines = set()
    for item in fields.get("S", fields["l"]).split(","):
        if "-" in item:
            first, last = item.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif item:
            lines.add(int(item))
    return lines or {int(fields["l"])}


def function_span(path, name):
    """First and last line of a function or task body"""
    first = None
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//")[0]
            if first is None and re.search(rf"\b(function|task)\b.*\b{re.escape(name)}\s*[(;]",
                                           code):
                first = number
            elif first is not None and re.search(r"\bend(function|task)\b", code):
                return first, number
    return None


def read_exclusions(path):
    """Read '<file>:<first>[-<last>]', '<file>:<function>()' or '<glob>' and a reason"""
    entries = []
    errors = []
    if not os.path.exists(path):
        return entries, [f"exclusion file {path} is missing"]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{path}:{number}"
            fields = line.split(None, 1)
            match = re.fullmatch(r"([^:]+)(?::(?:(\d+)(?:-(\d+))?|(\w+)\(\)))?", fields[0])
            if not match or len(fields) < 2:
                errors.append(f"{where}: needs '<file>[:<first>[-<last>] or :<function>()] "
                              "<reason>'")
                continue
            glob, first, last, function = match.groups()
            if first:
                first, last = int(first), int(last or first)
            if function:
                span = function_span(glob, function) if os.path.isfile(glob) else None
                if not span:
                    errors.append(f"{where}: no function or task {function} in {glob}")
                    continue
                first, last = span
            entries.append({"where": where, "glob": glob, "first": first, "last": last,
                            "label": fields[0], "reason": fields[1], "points": set(), "hit": set()})
    return entries, errors


def excluded_by(entries, path, line):
    for entry in entries:
        if not fnmatch.fnmatch(path, entry["glob"]):
            continue
        if entry["first"] is None or entry["first"] <= line <= entry["last"]:
            return entry
    return None


def cover_names(path):
    """Labels of the cover properties and names of the covergroups of a file"""
    names = []
    with open(path) as handle:
        text = handle.read()
    names += re.findall(r"^\s*(c_\w+)\s*:\s*$", text, re.M)
    names += re.findall(r"^\s*covergroup\s+(\w+)", text, re.M)
    return names


def test_out_root(out):
    return os.path.join(out, "tests")


def with_plusargs(test, overrides, out):
    """The test's row with each override replacing its plusarg of that name"""
    fixed, plusargs = test[:5], test[5:]
    for item in overrides + [f"+OUT={os.path.join(out, test[0], 'out')}"]:
        name = item.split("=", 1)[0] + "="
        if item.startswith("+OUT=") and not any(p.startswith(name) for p in plusargs):
            continue
        plusargs = [p for p in plusargs if not p.startswith(name)] + [item]
    return fixed + plusargs


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def source_line(path, line):
    try:
        with open(path, errors="replace") as handle:
            for number, text in enumerate(handle, 1):
                if number == line:
                    return " ".join(text.split())[:70]
    except OSError:
        pass
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--tests-list", default="dv/coverage/tests.list",
                        help="tests that a run without named tests measures")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900)
    parser.add_argument("--report", action="store_true",
                        help="report on the data that earlier runs left, without building or running")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    started = time.monotonic()
    failures = []
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    # Read the test lists and the exclusions
    tests = read_table(args.list, 5)
    chosen = {row[0]: row[1:] for row in read_table(args.tests_list, 1)}
    unknown = sorted((set(args.tests) | set(chosen)) - {t[0] for t in tests})
    if unknown:
        say(f"ERROR not in {args.list}: {' '.join(unknown)}")
        return 1
    wanted = set(args.tests or chosen)
    selected = [with_plusargs(t, chosen.get(t[0], []), test_out_root(args.out))
                for t in tests if t[0] in wanted]
    exclusions, errors = read_exclusions(args.exclusions)
    for message in errors:
        say(f"ERROR {message}")
    if errors or not selected:
        say("ERROR no test to run" if not selected else "ERROR exclusions unreadable")
        return 1

    # Build each file list and top module once, in the order of the list, and
    # run the tests of a build as soon as it is ready, so that the first and
    # largest build leaves the other jobs free for the smaller ones and tests
    rank = {name: index for index, name in enumerate(args.tests or chosen)}
    builds = {}
    for test in sorted(selected, key=lambda t: rank[t[0]]):
        builds.setdefault((test[1], test[2]), []).append(test)
    order = list(builds)
    known = {row[0] for row in read_table(args.known, 1)}
    build_root = os.path.join(out, "builds")
    test_out = os.path.join(out, "tests")
    os.makedirs(test_out, exist_ok=True)
    os.environ["COVERAGE_BUILDS"] = build_root
    runner = argparse.Namespace(hook=HOOK, sim="verilator", out=test_out, timeout=args.timeout)
    say(f"Building {len(order)} testbenches with coverage for {len(selected)} tests, "
        f"{args.jobs} jobs at a time")
    results = {}
    build_seconds = 0.0
    test_seconds = 0.0
    if args.report:
        # Judge each test by the log and data it left
        order = []
        for name, *_ in selected:
            log = os.path.join(test_out, name + ".log")
            text = open(log, errors="replace").read() if os.path.exists(log) else ""
            if PASSED.search(text) and os.path.exists(os.path.join(test_out, name, "coverage.dat")):
                results[name] = ("PASS", "earlier run", 0.0)
            elif "TEST FAILED" in text:
                results[name] = ("FAIL", "earlier run", 0.0)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {}
        for index, b in enumerate(order):
            duts = sorted({t[3] for t in builds[b]})
            # The largest build compiles on every job, the others on one
            future = pool.submit(build_one, b[0], b[1], duts,
                                 os.path.join(build_root, build_key(*b)),
                                 args.jobs if index == 0 else 1)
            pending[future] = ("build", b)
        while pending:
            done, _ = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                kind, item = pending.pop(future)
                if kind == "build":
                    filelist, top = item
                    ok, reason, seconds = future.result()
                    build_seconds += seconds
                    cpu = BUILD_CPU.get(os.path.join(build_root, build_key(filelist, top)), 0.0)
                    say(f"  {reason if ok else 'NOBUILD':8s} {top} from {filelist} ({seconds:.0f} s, "
                        f"{cpu:.0f} s of processor time)"
                        + ("" if ok else f": {reason}, log "
                           f"{os.path.join(build_root, build_key(filelist, top), 'build.log')}"))
                    if not ok:
                        failures.append(f"{top} from {filelist} does not build with coverage")
                        for test in builds[item]:
                            results[test[0]] = ("NOBUILD", reason, 0.0)
                        continue
                    for test in builds[item]:
                        pending[pool.submit(run_one, test, runner)] = ("test", test[0])
                else:
                    name, status, reason, seconds = future.result()
                    test_seconds += seconds
                    results[name] = (status, reason, seconds)
                    shown = status if status == "PASS" or name not in known else "KNOWN-FAIL"
                    say(f"  [{len(results):3d}/{len(selected)}] {shown:10s} {name} "
                        f"({seconds:.1f} s, {CPU_SECONDS.get(name, 0.0):.1f} s of processor time) "
                        f"{reason}")
    with open(os.path.join(test_out, "results.tsv"), "w") as handle:
        for name in sorted(results):
            status, reason, seconds = results[name]
            handle.write(f"{name}\t{status}\t{seconds:.1f}\t{CPU_SECONDS.get(name, 0.0):.1f}"
                         f"\t{reason}\n")
    cpu = resource.getrusage(resource.RUSAGE_CHILDREN)
    say(f"Builds took {build_seconds:.0f} s and tests {test_seconds:.0f} s of job time, "
        f"{cpu.ru_utime + cpu.ru_stime:.0f} s of processor time")

    # Collect the data of every test that ran
    data_files = []
    for name, *_ in selected:
        status, reason, _ = results.get(name, ("MISSING", "", 0.0))
        data = os.path.join(test_out, name, "coverage.dat")
        if status in ("NOBUILD", "TIMEOUT", "MISSING"):
            failures.append(f"{name} did not run ({status})")
            continue
        if status != "PASS" and name not in known:
            failures.append(f"{name} fails under Verilator: {reason}")
        if os.path.exists(data):
            data_files.append(data)
        elif status == "PASS":
            failures.append(f"{name} passed but wrote no coverage data")
        else:
            say(f"note: {name} failed ({status}) and wrote no coverage data")

    # Merge the data of every test
    merged = os.path.join(out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if not data_files:
        say("ERROR no coverage data to merge")
        say("coverage FAILED")
        return 1
    say(f"Merging {len(data_files)} coverage files")
    merge = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                           capture_output=True, text=True)
    if merge.returncode != 0 or not os.path.exists(merged):
        say(merge.stdout + merge.stderr)
        say("ERROR verilator_coverage could not merge the data")
        say("coverage FAILED")
        return 1
    try:
        points = parse_points(merged)
    except ValueError as error:
        say(f"ERROR {error}")
        say("coverage FAILED")
        return 1

    # Sum each point over instances and split by kind
    line_count = {}
    branches = {}
    user = {}
    for fields, count in points:
        path, kind = fields["f"], fields.get("t", "")
        key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""),
               fields.get("S", ""))
        if kind in ("line", "branch") and is_rtl(path):
            entry = excluded_by(exclusions, path, int(fields["l"]))
            if entry:
                entry["points"].add(key)
                if count > 0:
                    entry["hit"].add(key)
                continue
            for line in span_lines(fields):
                if excluded_by(exclusions, path, line):
                    continue
                line_count[(path, line)] = max(line_count.get((path, line), 0), count)
            if kind == "branch":
                branches[key] = branches.get(key, 0) + count
        elif kind not in ("line", "branch", "toggle", "expr"):
            # Bins of a covergroup share its line, so they are told apart by name
            label = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
            user_key = (path, int(fields["l"]), label)
            user[user_key] = user.get(user_key, 0) + count
    for entry in exclusions:
        if not entry["points"] and not args.tests:
            failures.append(f"{entry['where']}: exclusion matches no coverage point")
        if entry["hit"]:
            failures.append(f"{entry['where']}: {len(entry['hit'])} excluded points were hit, "
                            "so the code is reachable")

    # Sum per unit folder, per file and in total
    per_file = {}
    for (path, _), count in line_count.items():
        row = per_file.setdefault(path, [0, 0, 0, 0])
        row[0] += 1
        row[1] += count > 0
    for (path, *_), count in branches.items():
        row = per_file.setdefault(path, [0, 0, 0, 0])
        row[2] += 1
        row[3] += count > 0
    per_unit = {}
    for path, row in per_file.items():
        unit = os.path.dirname(path)[len("rtl/"):] or "."
        total = per_unit.setdefault(unit, [0, 0, 0, 0])
        for index in range(4):
            total[index] += row[index]
    total = [sum(r[i] for r in per_unit.values()) for i in range(4)]

    # Group uncovered lines into ranges
    groups = []
    for path in sorted(per_file):
        measured = sorted(line for (p, line) in line_count if p == path)
        run = []
        for line in measured + [None]:
            if line is not None and line_count[(path, line)] == 0:
                run.append(line)
                continue
            if run:
                groups.append((len(run), path, run[0], run[-1]))
            run = []
    groups.sort(key=lambda g: (-g[0], g[1], g[2]))

    # Find shipped RTL files that no test measured
    shipped = subprocess.run(FLIST + ["sources"] + SHIPPED_LISTS, capture_output=True,
                             text=True).stdout.split()
    unmeasured = sorted({os.path.normpath(p) for p in shipped if is_rtl(os.path.normpath(p))}
                        - set(per_file))

    # Annotate the RTL sources with their counts
    rtl_only = os.path.join(out, "rtl.dat")
    with open(merged, errors="replace") as source, open(rtl_only, "w") as target:
        for line in source:
            match = POINT.match(line)
            if match:
                path = re.search(r"(?:^|\x01)f\x02([^\x01]*)", match.group(1))
                number = re.search(r"(?:^|\x01)l\x02(\d+)", match.group(1))
                path = os.path.normpath(path.group(1)) if path else ""
                if not is_rtl(path) or excluded_by(exclusions, path, int(number.group(1))):
                    continue
            target.write(line)
    annotated = os.path.join(out, "annotated")
    subprocess.run(["rm", "-rf", annotated])
    annotate = subprocess.run(["verilator_coverage", "--annotate", annotated,
                               "--annotate-min", "1", "--annotate-all", rtl_only],
                              capture_output=True, text=True)
    if annotate.returncode != 0:
        say(annotate.stdout + annotate.stderr)
        failures.append("verilator_coverage could not annotate the sources")

    # Write the summary
    report = []
    report.append(f"RTL coverage under Verilator, {len(data_files)} of {len(selected)} tests "
                  f"merged, minimum {MINIMUM:.0f} % of lines and of branches")
    report.append("")
    report.append(f"{'Unit':16s} {'Lines':>15s} {'%':>6s} {'Branches':>15s} {'%':>6s}")
    for unit in sorted(per_unit):
        r = per_unit[unit]
        report.append(f"{unit:16s} {r[1]:7d}/{r[0]:<7d} {percent(r[1], r[0]):6.1f} "
                      f"{r[3]:7d}/{r[2]:<7d} {percent(r[3], r[2]):6.1f}")
    report.append(f"{'total':16s} {total[1]:7d}/{total[0]:<7d} {percent(total[1], total[0]):6.1f} "
                  f"{total[3]:7d}/{total[2]:<7d} {percent(total[3], total[2]):6.1f}")
    report.append("")
    report.append(f"{'File':44s} {'Lines %':>8s} {'Branches %':>11s}")
    for path in sorted(per_file):
        r = per_file[path]
        report.append(f"{path:44s} {percent(r[1], r[0]):8.1f} "
                      + (f"{percent(r[3], r[2]):11.1f}" if r[2] else f"{'-':>11s}"))
    if unmeasured:
        report.append("")
        report.append("Shipped RTL files without a measured line or branch (packages, "
                      "interfaces and continuous assignments have none):")
        report += [f"  {path}" for path in unmeasured]
    report.append("")
    report.append(f"Largest groups of uncovered lines ({min(len(groups), UNCOVERED_SHOWN)} "
                  f"of {len(groups)}):")
    for size, path, first, last in groups[:UNCOVERED_SHOWN]:
        where = f"{path}:{first}" + (f"-{last}" if last != first else "")
        report.append(f"  {size:4d} {where:44s} {source_line(path, first)}")
    report.append("")
    if exclusions:
        report.append("Exclusions:")
        for entry in exclusions:
            span = f" (lines {entry['first']}-{entry['last']})" if entry["first"] else ""
            report.append(f"  {entry['label']}{span}: {len(entry['points'])} points, "
                          f"{len(entry['hit'])} hit. {entry['reason']}")
    else:
        report.append("Exclusions: none")
    report.append("")
    never = sorted(k for k, count in user.items() if count == 0)
    report.append(f"Cover points (cover properties and covergroup bins): {len(user)}, "
                  f"never hit: {len(never)}")
    for key in sorted(user):
        path, line, label = key
        report.append(f"  {'NEVER' if user[key] == 0 else 'hit':5s} {user[key]:10d} "
                      f"{path}:{line} {label}")

    # Every cover point of the plan must be measured and hit on a full run
    missing = []
    for path in sorted(p for pattern in COVER_FILES for p in glob.glob(pattern)):
        measured = [key[2] for key in user if key[0] == path]
        missing += [(name, path) for name in cover_names(path)
                    if not any(re.search(rf"(^|\.){name}($|\.)", label) for label in measured)]
    if not args.tests:
        for name, path in missing:
            failures.append(f"cover point {name} of {path} was not measured")
        for path, line, label in never:
            failures.append(f"cover point {label} ({path}:{line}) was never hit")
    elif never or missing:
        report.append(f"note: {len(never)} cover points never hit and {len(missing)} not measured "
                      "by the tests chosen")

    # Judge the totals
    report.append("")
    for metric, hit, count in (("lines", total[1], total[0]), ("branches", total[3], total[2])):
        if count == 0:
            failures.append(f"no RTL {metric} were measured")
        elif percent(hit, count) < MINIMUM:
            failures.append(f"RTL {metric} at {percent(hit, count):.1f} %, "
                            f"under the minimum of {MINIMUM:.0f} %")
    for message in failures:
        report.append(f"FAILED {message}")
    report.append(f"coverage {'FAILED' if failures else 'PASSED'}: lines "
                  f"{percent(total[1], total[0]):.1f} %, branches "
                  f"{percent(total[3], total[2]):.1f} %, "
                  f"{time.monotonic() - started:.0f} s")
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    say("")
    say("\n".join(report))
    say(f"Summary in {os.path.join(args.out, 'summary.txt')}, annotated sources in "
        f"{os.path.join(args.out, 'annotated')}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
