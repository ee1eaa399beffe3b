#!/usr/bin/env python3
"""Write copies of the common and queue manager packages for the proof of the
whole queue manager: 2 pipes, 2 ports of 2 cycle queues and 2 best-effort
queues, descriptors of 4 bits, blocks of 2 descriptors with 2 merge lanes
(a merge never takes more than a block's room), and a write-back buffer, free
buffer and return queue sized for the few blocks that the bounded proof can
use. Every edit must apply exactly once, so a change of either package stops
the proof."""

import sys

COMMON_EDITS = [
    ("localparam int NUM_PIPES = 4;", "localparam int NUM_PIPES = 2;"),
    ("localparam int PIPE_W = 2;", "localparam int PIPE_W = 1;"),
    ("localparam int NUM_PORTS = 4;", "localparam int NUM_PORTS = 2;"),
    ("localparam int PORT_W = 2;", "localparam int PORT_W = 1;"),
    ("localparam int NUM_BE_CLASSES = 8;", "localparam int NUM_BE_CLASSES = 2;"),
    ("localparam int BE_CLASS_W = 3;", "localparam int BE_CLASS_W = 1;"),
    ("localparam int MAX_N = 8;", "localparam int MAX_N = 2;"),
    ("localparam int CYCLE_W = 3;", "localparam int CYCLE_W = 1;"),
    ("localparam int QUEUES_PER_PORT = 16;", "localparam int QUEUES_PER_PORT = 4;"),
    ("localparam int QIDX_W = 4;", "localparam int QIDX_W = 2;"),
    ("    logic              best_effort;\n    logic [2:0]        index;",
     "    logic              best_effort;\n    logic [0:0]        index;"),
]

QUEUE_EDITS = [
    ("localparam int MERGE_LANES = 4;", "localparam int MERGE_LANES = 2;"),
    ("localparam int BLOCK_DESCS = 8;", "localparam int BLOCK_DESCS = 2;"),
    ("localparam int NUM_BLOCKS = BUF_CELLS / BLOCK_DESCS + 288;",
     "localparam int NUM_BLOCKS = 64;"),
    ("localparam int WB_DEPTH = 68;", "localparam int WB_DEPTH = 12;"),
    ("localparam int FREE_DEPTH = 78;", "localparam int FREE_DEPTH = 16;"),
    ("localparam int RETURN_DEPTH = 52;", "localparam int RETURN_DEPTH = 12;"),
    ("localparam int RETURN_LOW = 8;", "localparam int RETURN_LOW = 4;"),
]


def edit(source, target, edits):
    """Apply each edit once to source and write target"""
    text = open(source).read()
    for old, new in edits:
        count = text.count(old)
        if count != 1:
            sys.exit(f"small_qm: found '{old.strip()}' {count} times in {source}, expected 1")
        text = text.replace(old, new)
    open(target, "w").write(text)
    print(f"small_qm: wrote {target}")


common_in, common_out, queue_in, queue_out = sys.argv[1:5]
edit(common_in, common_out, COMMON_EDITS)
edit(queue_in, queue_out, QUEUE_EDITS)
