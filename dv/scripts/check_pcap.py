#!/usr/bin/env python3
"""Decode the testbench captures with tshark and check the egress marking.

Every egress frame is matched to its ingress copy by source address. Its MPLS
TC or DSCP must be the one the reference model expects, every other TC, DSCP
and ECN value and every TTL must be unchanged, and every IPv4 header checksum
that verified as sent must still verify. Exits non-zero on any mismatch or
when the check cannot run.
"""

import argparse
import glob
import os
import shutil
import subprocess
import sys

FIELDS = [
    "eth.src",
    "mpls.exp",
    "mpls.ttl",
    "ip.dsfield.dscp",
    "ip.dsfield.ecn",
    "ip.ttl",
    "ip.checksum.status",
    "ipv6.tclass.dscp",
    "ipv6.tclass.ecn",
    "ipv6.hlim",
]


def decode(path):
    """Rows of FIELDS, each a list of values, one row per frame."""
    command = ["tshark", "-n", "-r", path, "-o", "ip.check_checksum:TRUE", "-T", "fields", "-E", "separator=/t",
               "-E", "occurrence=a", "-E", "aggregator=,"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("tshark failed on %s: %s" % (path, result.stderr.strip()))
    rows = []
    for line in result.stdout.splitlines():
        cells = line.split("\t")
        cells += [""] * (len(FIELDS) - len(cells))
        rows.append({name: [v for v in cell.split(",") if v != ""] for name, cell in zip(FIELDS, cells)})
    return rows


def mark(row):
    """Frame mark from the source address bytes 2 to 5."""
    octets = row["eth.src"][0].split(":") if row["eth.src"] else []
    return "".join(octets[2:6]) if len(octets) == 6 else None


def number(text):
    return int(text, 0)


def check_frame(port, row, sent, expect):
    """Problems found in one egress frame."""
    problems = []
    kind, depth, value = expect

    # TTL and hop limit never change
    for field in ("mpls.ttl", "ip.ttl", "ipv6.hlim"):
        if row[field] != sent[field]:
            problems.append("%s %s, sent %s" % (field, row[field], sent[field]))

    # An IPv4 checksum that verified as sent still verifies (tshark status 1 is
    # good), and a rewritten header always does. Random payload behind labels
    # can look like an IPv4 header whose checksum never verified.
    sent_status = sent["ip.checksum.status"]
    out_status = row["ip.checksum.status"]
    if len(out_status) != len(sent_status):
        problems.append("IPv4 headers %s, sent %s" % (out_status, sent_status))
    else:
        for index, (status, before) in enumerate(zip(out_status, sent_status)):
            must_verify = before == "1" or (kind == 2 and index == 0)
            if (must_verify and status != "1") or (not must_verify and status != before):
                problems.append("IPv4 checksum status %s, sent %s" % (out_status, sent_status))
                break

    # The tag field holds the expected value, everything else is as sent
    exp_out = [number(v) for v in row["mpls.exp"]]
    exp_in = [number(v) for v in sent["mpls.exp"]]
    dscp_out = [number(v) for v in row["ip.dsfield.dscp"]]
    dscp_in = [number(v) for v in sent["ip.dsfield.dscp"]]
    dscp6_out = [number(v) for v in row["ipv6.tclass.dscp"]]
    dscp6_in = [number(v) for v in sent["ipv6.tclass.dscp"]]
    if kind == 1:
        if depth >= len(exp_out) or exp_out[depth] != value:
            problems.append("MPLS TC at depth %d is %s, expected %d" % (depth, exp_out, value))
        elif exp_out[:depth] + exp_out[depth + 1:] != exp_in[:depth] + exp_in[depth + 1:]:
            problems.append("other MPLS TC values changed: %s, sent %s" % (exp_out, exp_in))
        expected_dscp, expected_dscp6 = dscp_in, dscp6_in
    else:
        if exp_out != exp_in:
            problems.append("MPLS TC %s, sent %s" % (exp_out, exp_in))
        expected_dscp = [value] + dscp_in[1:] if kind == 2 and dscp_in else dscp_in
        expected_dscp6 = [value] + dscp6_in[1:] if kind == 3 and dscp6_in else dscp6_in
    if dscp_out != expected_dscp:
        problems.append("IPv4 DSCP %s, expected %s" % (dscp_out, expected_dscp))
    if dscp6_out != expected_dscp6:
        problems.append("IPv6 DSCP %s, expected %s" % (dscp6_out, expected_dscp6))
    for field in ("ip.dsfield.ecn", "ipv6.tclass.ecn"):
        if row[field] != sent[field]:
            problems.append("%s %s, sent %s" % (field, row[field], sent[field]))
    return ["port %d frame %s: %s" % (port, mark(row), p) for p in problems]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="folder with ingress_*.pcap, egress_*.pcap, expect_*.txt")
    args = parser.parse_args()

    if shutil.which("tshark") is None:
        print("check_pcap: tshark is not installed, so the captures cannot be checked")
        return 2
    ingress_files = sorted(glob.glob(os.path.join(args.dir, "ingress_*.pcap")))
    egress_files = sorted(glob.glob(os.path.join(args.dir, "egress_*.pcap")))
    if len(ingress_files) != 4 or len(egress_files) != 4:
        print("check_pcap: expected four ingress and four egress captures in %s" % args.dir)
        return 2

    # Ingress copies by mark
    sent = {}
    for path in ingress_files:
        for row in decode(path):
            sent[mark(row)] = row
    print("check_pcap: %d ingress frames" % len(sent))

    problems = []
    checked = 0
    for port in range(4):
        expectations = {}
        with open(os.path.join(args.dir, "expect_%d.txt" % port)) as text:
            for line in text:
                tag, kind, depth, value = line.split()
                expectations[tag.lower()] = (int(kind), int(depth), int(value))
        rows = decode(os.path.join(args.dir, "egress_%d.pcap" % port))
        for row in rows:
            tag = mark(row)
            if tag not in sent:
                problems.append("port %d frame %s: not in any ingress capture" % (port, tag))
                continue
            if tag not in expectations:
                problems.append("port %d frame %s: no expectation from the model" % (port, tag))
                continue
            problems += check_frame(port, row, sent[tag], expectations.pop(tag))
            checked += 1
        for tag in expectations:
            problems.append("port %d frame %s: expected in the capture and missing" % (port, tag))
        print("check_pcap: port %d, %d frames decoded" % (port, len(rows)))

    for problem in problems[:50]:
        print("check_pcap: " + problem)
    if checked == 0:
        print("check_pcap: no egress frame to check")
        return 1
    if problems:
        print("check_pcap: %d problems in %d frames" % (len(problems), checked))
        return 1
    print("check_pcap: %d frames checked, all correct" % checked)
    return 0


if __name__ == "__main__":
    sys.exit(main())
