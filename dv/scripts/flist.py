#!/usr/bin/env python3
"""File list reader

  flist.py check LIST..           fail if a listed file is missing
  flist.py sources LIST..         print HDL sources, one a line
  flist.py models LIST..          print C model files, one a line
  flist.py modules LIST..         print the modules the sources define
  flist.py split LIST OUT [SKIP]  write LIST flattened to OUT, without C files
                                  and without sources matching regex SKIP
"""

import os
import re
import shlex
import sys

C_SUFFIXES = (".c", ".cc", ".cpp")


def read_words(path, seen):
    if path in seen:
        sys.exit(f"flist: {path} includes itself")
    seen = seen | {path}
    with open(path) as handle:
        text = re.sub(r"/\*.*?\*/", " ", handle.read(), flags=re.S)
    words = []
    for line in text.splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("#"):
            continue
        words += shlex.split(line)
    out = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = words[index + 1]
            if word == "-F":
                nested = os.path.join(os.path.dirname(path), nested)
            out.append(("list", nested))
            out += read_words(nested, seen) if os.path.isfile(nested) else [("missing", nested)]
            index += 2
            continue
        if word.startswith("+") or word.startswith("-"):
            out.append(("option", word))
        elif word.endswith(C_SUFFIXES):
            out.append(("model", word))
        else:
            out.append(("source", word))
        index += 1
    return out


def entries(lists):
    out = []
    for path in lists:
        if not os.path.isfile(path):
            out.append(("missing", path))
            continue
        out += read_words(path, frozenset())
    return out


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    command, lists = sys.argv[1], sys.argv[2:]

    # Split off C models for tools that link them apart
    if command == "split":
        skip = re.compile(lists[2]) if len(lists) > 2 else None
        words = [w for kind, w in entries(lists[:1])
                 if kind == "option" or (kind == "source" and not (skip and skip.search(w)))]
        with open(lists[1], "w") as handle:
            handle.write("\n".join(words) + "\n")
        return

    found = entries(lists)
    missing = [w for kind, w in found if kind == "missing"]
    missing += [w for kind, w in found if kind in ("source", "model") and not os.path.isfile(w)]
    if command == "check":
        for path in missing:
            print(f"flist: missing file {path}", file=sys.stderr)
        sys.exit(1 if missing else 0)
    if command == "sources":
        print("\n".join(w for kind, w in found if kind == "source"))
    elif command == "models":
        print("\n".join(w for kind, w in found if kind == "model"))
    elif command == "modules":
        names = []
        for kind, path in found:
            if kind == "source" and os.path.isfile(path):
                with open(path) as handle:
                    text = re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S)
                    text = re.sub(r"//.*", "", text)
                names += re.findall(r"^\s*module\s+(?:automatic\s+|static\s+)?(\w+)", text, flags=re.M)
        print("\n".join(names))
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
