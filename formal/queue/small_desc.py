#!/usr/bin/env python3
"""Write a copy of the common package whose frame descriptor keeps only the
fields the queue lists read, a few bits each, for the queue list proof."""

import re
import sys

SMALL_DESC = """  typedef struct packed {
    logic [1:0] head_cell;
    logic cells;
    logic length;
  } desc_t;"""

source, target = sys.argv[1], sys.argv[2]
text = open(source).read()
pattern = re.compile(r"  typedef struct packed \{\n(?:(?!  typedef).)*?\n  \} desc_t;", re.S)
text, count = pattern.subn(SMALL_DESC, text)
if count != 1:
    sys.exit(f"small_desc: found {count} descriptor types in {source}, expected 1")
open(target, "w").write(text)
print(f"small_desc: wrote {target}")
