#!/usr/bin/env python3
"""Mutant draw

  mutants_draw.py --seed S --count N --test TEST [--kind control|data] FILE..
"""

import argparse
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"

# Loop bounds are skipped, because they mostly change elaboration only
SKIP = re.compile(r"^\s*(//|$|module\b|endmodule|import\b|input\b|output\b|inout\b|"
                  r"parameter\b|localparam\b|typedef\b|`|end\b|begin\b|endcase|"
                  r"function\b|endfunction|endgenerate|\)|\(|bind\b|for\b)")
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|\?|valid|ready|state|enable|_en\b|"
                     r"\bwe\b|full|empty|grant|request|\bsel|stall|flush")
DECL = re.compile(r"^\s*(logic|wire|reg|bit|int|integer)\b[^=]*;\s*$")


def bump(match):
    return str(int(match.group(0)) + 1)


# Fault operators, in a fixed order: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<![<=!])<(?![<=])(?=\s)", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])(?=\s)", ">="),
    ("add-to-sub", r"(?<![+\w'])\s\+\s(?![+:])", " - "),
    ("sub-to-add", r"(?<=\w)\s-\s(?!:)", " + "),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<![&])\s&\s(?!&)", " | "),
    ("bitor-to-bitand", r"(?<![|])\s\|\s(?!\|)", " & "),
    ("invert-condition", r"\bif \((.*)\)(\s*begin)?\s*$", r"if (!(\1))\2"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("drop-and-term", r"\s*&&\s*!?[\w.\[\]]+", ""),
    ("drop-or-term", r"\s*\|\|\s*!?[\w.\[\]]+", ""),
    ("drop-not", r"!(?!=)", ""),
    ("constant-plus-one", r"(?<=\d'd)\d+|(?<![\w'.])\d+(?![\w'.])", bump),
]


def faults(text):
    out = []
    for name, pattern, replacement in OPERATORS:
        new = re.sub(pattern, replacement, text, count=1)
        if new != text:
            out.append((name, new))
    return out


def eligible(files, kind):
    rows = []
    for path in files:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.strip()
                if SKIP.match(text) or DECL.match(text) or "$" in text:
                    continue
                code = text.split("//")[0].rstrip()
                line_kind = "control" if CONTROL.search(code) else "data"
                if faults(code) and (kind is None or kind == line_kind):
                    rows.append(f"{path}\t{number}\t{line_kind}")
    return rows


def shuffle(items, count, seed):
    # Seeded draw with shuf, so the choice can be repeated by hand
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--kind", choices=["control", "data"])
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    # Number rows after those already in the table
    with open(TABLE) as handle:
        ids = [line.split("\t")[0] for line in handle if line.startswith("m")]
    next_id = max([int(i[1:]) for i in ids] + [0]) + 1
    taken = set()
    with open(TABLE) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if line.startswith("m") and len(fields) > 2:
                taken.add((fields[1], fields[2]))

    # Draw lines, then one operator a line
    candidates = [r for r in eligible(args.files, args.kind)
                  if tuple(r.split("\t")[:2]) not in taken]
    picked = shuffle(candidates, args.count, args.seed)
    rows = []
    for entry in picked:
        path, number, line_kind = entry.split("\t")
        with open(path) as handle:
            old = handle.read().splitlines()[int(number) - 1].strip()
        code, _, comment = old.partition("//")
        code = code.rstrip()
        options = faults(code)
        choice = shuffle([str(i) for i in range(len(options))], 1, f"{args.seed}{path}{number}")
        name, new = options[int(choice[0])]
        if comment:
            new += " //" + comment
        rows.append(f"m{next_id:02d}\t{path}\t{number}\t{old}\t{new}\t{args.test}\t{line_kind}\t")
        print(f"m{next_id:02d} {path}:{number} {name}: {old}  ->  {new}")
        next_id += 1
    if len(picked) < args.count:
        print(f"only {len(picked)} eligible lines", file=sys.stderr)
    with open(TABLE, "a") as handle:
        handle.write("".join(r + "\n" for r in rows))


if __name__ == "__main__":
    sys.exit(main())
