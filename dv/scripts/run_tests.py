#!/usr/bin/env python3
"""Regression runner"""

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

PASS_LINE = re.compile(r"^TEST PASSED checks=(\d+)\s*$", re.M)
FAIL_LINE = re.compile(r"^TEST FAILED", re.M)
# Processor seconds of each test that ran, its children included
CPU_SECONDS = {}


def read_table(path, min_fields):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) < min_fields:
                sys.exit(f"{path}:{number}: cannot parse line: {line}")
            rows.append(fields)
    return rows


def run_one(test, args):
    name, filelist, top, dut, seed = test[:5]
    log = os.path.join(args.out, f"{name}.log")
    work = os.path.join(args.out, name)
    command = [args.hook, args.sim, log, work, filelist, top, dut, seed] + test[5:]
    start = time.monotonic()

    # Run in its own process group so a timeout ends the whole tree, and
    # wait with wait4 to read the processor time of the test and its children
    process = subprocess.Popen(command, start_new_session=True,
                               stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(args.timeout, expire)
    timer.start()
    _, wait_status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(wait_status)
    code = process.returncode
    seconds = time.monotonic() - start
    CPU_SECONDS[name] = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        with open(log, "a") as handle:
            handle.write(f"\nTEST FAILED wall-clock timeout after {args.timeout} s\n")
        return name, "TIMEOUT", f"timeout after {args.timeout} s", seconds

    # Judge the log
    try:
        with open(log, errors="replace") as handle:
            text = handle.read()
    except OSError:
        return name, "NOBUILD", "no log written", seconds
    failed = FAIL_LINE.search(text)
    reason = text[failed.start():].splitlines()[0] if failed else ""
    if code == 2:
        return name, "NOBUILD", reason or "does not build", seconds
    passed = PASS_LINE.findall(text)
    if failed:
        return name, "FAIL", reason, seconds
    if code != 0:
        return name, "FAIL", f"simulator exit {code}", seconds
    if not passed or int(passed[-1]) == 0:
        return name, "FAIL", "no TEST PASSED line with checks > 0", seconds
    return name, "PASS", f"checks={passed[-1]}", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--hook", required=True)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=900)
    parser.add_argument("--except", dest="leave_out", default=None,
                        help="a list whose first field names tests to leave out")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    args.hook = os.path.abspath(args.hook)

    # Read the lists
    tests = read_table(args.list, 5)
    known = {row[0]: " ".join(row[1:]) for row in read_table(args.known, 1)}
    names = [t[0] for t in tests]
    errors = []
    for name in sorted({n for n in names if names.count(n) > 1}):
        errors.append(f"test {name} is listed twice")
    for name in sorted(set(args.tests) - set(names)):
        errors.append(f"test {name} is not in {args.list}")
    if not args.tests:
        for name in sorted(set(known) - set(names)):
            errors.append(f"known failure {name} names no test: remove it from {args.known}")
    selected = [t for t in tests if not args.tests or t[0] in args.tests]
    if args.leave_out:
        left = {row[0] for row in read_table(args.leave_out, 1)}
        for name in sorted(left - set(names)):
            errors.append(f"test {name} of {args.leave_out} is not in {args.list}")
        selected = [t for t in selected if t[0] not in left]
        print(f"Leaving out {len(left)} tests of {args.leave_out}, which run there")
    for message in errors:
        print(f"ERROR {message}")
    if not selected:
        print("ERROR no test to run")
    if errors or not selected:
        print("0 passed, 1 failed")
        return 1

    # Run in parallel and report each result as it arrives
    os.makedirs(args.out, exist_ok=True)
    print(f"Running {len(selected)} tests on {args.sim}, {args.jobs} at a time")
    sys.stdout.flush()
    results = []
    # Start the two-node chain, then the other whole-top benches, because they
    # run longest and would otherwise leave one core busy alone at the end
    longest_first = ("dv/top/tb_chain", "dv/top/", "dv/regs/")
    selected.sort(key=lambda t: next((rank for rank, prefix in enumerate(longest_first)
                                      if t[1].startswith(prefix)), len(longest_first)))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, t, args) for t in selected]
        for count, future in enumerate(as_completed(futures), 1):
            name, status, reason, seconds = future.result()
            shown = status if status == "PASS" else "FAIL"
            if status != "PASS" and name in known:
                shown = "KNOWN-FAIL"
            results.append((name, status, shown, reason, seconds))
            print(f"[{count:3d}/{len(selected)}] {shown:10s} {name} ({seconds:.1f} s, "
                  f"{CPU_SECONDS.get(name, 0.0):.1f} s of processor time) {reason}")
            sys.stdout.flush()

    # Keep a table for other scripts
    with open(os.path.join(args.out, "results.tsv"), "w") as handle:
        for name, status, _, reason, seconds in sorted(results):
            handle.write(f"{name}\t{status}\t{seconds:.1f}\t{CPU_SECONDS.get(name, 0.0):.1f}"
                         f"\t{reason}\n")

    # Summarize
    passed = [r for r in results if r[2] == "PASS"]
    failed = [r for r in results if r[2] == "FAIL"]
    known_failed = [r for r in results if r[2] == "KNOWN-FAIL"]
    stale = [r for r in passed if r[0] in known]
    for name, _, _, reason, _ in sorted(failed):
        print(f"FAILED {name}: {reason} (log {os.path.join(args.out, name + '.log')})")
    for name, _, _, _, _ in sorted(known_failed):
        print(f"KNOWN-FAIL {name}: {known[name]}")
    for name, _, _, _, _ in sorted(stale):
        print(f"ERROR {name} passes now: remove it from {args.known}")
    if known_failed:
        print(f"{len(known_failed)} known failures")
    print(f"Tests used {sum(CPU_SECONDS.values()):.0f} s of processor time")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or stale else 0


if __name__ == "__main__":
    sys.exit(main())
