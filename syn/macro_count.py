#!/usr/bin/env python3
"""Count the RAM macros of a hierarchical netlist, through every level of the hierarchy."""

import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
END = re.compile(r"^\s*endmodule\b")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "module", "supply0", "supply1"}


# Collect the cells each module instantiates directly
def read_netlist(path):
    modules = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            if match := MODULE.match(line):
                current = modules.setdefault(match[1], {})
            elif END.match(line):
                current = None
            elif current is not None and (match := INSTANCE.match(line)):
                if match[1] not in KEYWORDS:
                    current[match[1]] = current.get(match[1], 0) + 1
    return modules


# Add up macros below a module
def count(modules, name, pattern, memo):
    if name in memo:
        return memo[name]
    total = 0
    for cell, copies in modules.get(name, {}).items():
        if pattern.match(cell):
            total += copies
        elif cell in modules:
            total += copies * count(modules, cell, pattern, memo)
    memo[name] = total
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("--pattern", default=r"fake(ram|regfile)", help="macro cell names")
    args = parser.parse_args()
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f"macro count: no module {args.top} in {args.netlist}")
    print(f"macros {count(modules, args.top, re.compile(args.pattern), {})}")


if __name__ == "__main__":
    main()
