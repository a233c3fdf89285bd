#!/usr/bin/env python3
"""Decode the egress pcaps of a test with tshark and compare their headers with the model's
expected.csv.

The folder holds tx_p<port>.pcap, written in the order frames left each port, and
expected.csv with one row per frame in the same order. Every header field in the file is
compared: addresses, VLAN tags, R-TAG, IPv4 or IPv6 addresses, DSCP and protocol, and the
UDP or TCP ports. The exit status is 1 on any difference and 2 if a file or tshark is
missing.
"""

import argparse
import csv
import ipaddress
import os
import shutil
import subprocess
import sys

NUM_PORTS = 8
TPID_CTAG = 0x8100
TPID_STAG = 0x88A8

FIELDS = (
    "frame.len",
    "eth.dst",
    "eth.src",
    "eth.type",
    "vlan.id",
    "vlan.priority",
    "vlan.dei",
    "ieee8021ad.id",
    "ieee8021ad.priority",
    "ieee8021ad.dei",
    "rtag.seqno",
    "ip.src",
    "ip.dst",
    "ip.dsfield.dscp",
    "ip.proto",
    "ipv6.src",
    "ipv6.dst",
    "ipv6.tclass.dscp",
    "ipv6.nxt",
    "udp.srcport",
    "udp.dstport",
    "tcp.srcport",
    "tcp.dstport",
)

# dissectors that would read payload bytes as further headers
DISABLED = ("vxlan", "geneve")


def decode(tshark, path):
    """One dictionary of header values per frame, in file order."""
    cmd = [tshark, "-r", path, "-n", "-T", "fields", "-E", "separator=\t", "-E", "occurrence=a",
           "-E", "aggregator=|"]
    for proto in DISABLED:
        cmd += ["--disable-protocol", proto]
    for field in FIELDS:
        cmd += ["-e", field]
    out = subprocess.run(cmd, check=True, capture_output=True, text=True).stdout
    frames = []
    for line in out.splitlines():
        values = dict(zip(FIELDS, line.split("\t")))
        frames.append(summarize(values))
    return frames


def first(value):
    return value.split("|")[0] if value else ""


def flag(value):
    return 1 if first(value) in ("1", "True", "true") else 0


def count(value):
    return len(value.split("|")) if value else 0


def nth(value, index):
    values = value.split("|") if value else []
    return values[index] if index < len(values) else ""


def number(value):
    """A decimal or 0x-prefixed field, or None when tshark left it empty."""
    value = first(value)
    if not value:
        return None
    return int(value, 0)


def summarize(values):
    """The fields the model predicts, from tshark's view of one frame."""
    outer_type = int(first(values["eth.type"]), 16) if values["eth.type"] else 0
    tags = count(values["vlan.id"]) + count(values["ieee8021ad.id"])
    summary = {
        "length": int(values["frame.len"]),
        "da": first(values["eth.dst"]).lower(),
        "sa": first(values["eth.src"]).lower(),
        "tags": tags,
        "vid": None,
        "pcp": None,
        "dei": None,
        "rtag": 1 if values["rtag.seqno"] else 0,
        "seq": int(first(values["rtag.seqno"])) if values["rtag.seqno"] else None,
    }
    if outer_type == TPID_STAG:
        prefix = "ieee8021ad"
    elif outer_type == TPID_CTAG:
        prefix = "vlan"
    else:
        prefix = None
    if prefix:
        summary["vid"] = int(first(values[prefix + ".id"]))
        summary["pcp"] = int(first(values[prefix + ".priority"]))
        summary["dei"] = flag(values[prefix + ".dei"])

    # the inner tag is the next value of either tag field
    summary["inner_vid"] = None
    if tags > 1:
        if prefix == "ieee8021ad":
            inner = first(values["vlan.id"]) or nth(values["ieee8021ad.id"], 1)
        else:
            inner = nth(values["vlan.id"], 1) or first(values["ieee8021ad.id"])
        summary["inner_vid"] = int(inner) if inner else None

    summary["ip"] = 0
    if values["ip.src"]:
        summary.update(ip=4, src_ip=ipaddress.ip_address(first(values["ip.src"])),
                       dst_ip=ipaddress.ip_address(first(values["ip.dst"])),
                       dscp=number(values["ip.dsfield.dscp"]),
                       protocol=number(values["ip.proto"]))
    elif values["ipv6.src"]:
        summary.update(ip=6, src_ip=ipaddress.ip_address(first(values["ipv6.src"])),
                       dst_ip=ipaddress.ip_address(first(values["ipv6.dst"])),
                       dscp=number(values["ipv6.tclass.dscp"]),
                       protocol=number(values["ipv6.nxt"]))
    layer4 = "udp" if values["udp.srcport"] else "tcp" if values["tcp.srcport"] else None
    summary["src_port"] = number(values[layer4 + ".srcport"]) if layer4 else None
    summary["dst_port"] = number(values[layer4 + ".dstport"]) if layer4 else None
    return summary


def mac(hex12):
    return ":".join(hex12[i:i + 2] for i in range(0, 12, 2)).lower()


def expected_rows(path):
    rows = {p: [] for p in range(NUM_PORTS)}
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle):
            rows[int(row["port"])].append(row)
    for port in rows:
        rows[port].sort(key=lambda r: int(r["index"]))
    return rows


def compare(port, index, want, got):
    """Differences between one expected row and one decoded frame."""
    if want["da"] == "unexpected":
        return ["frame was not predicted by the model"]
    problems = []
    checks = [
        ("length", int(want["length"]), got["length"]),
        ("da", mac(want["da"]), got["da"]),
        ("sa", mac(want["sa"]), got["sa"]),
        ("tags", int(want["tags"]), got["tags"]),
        ("rtag", int(want["rtag"]), got["rtag"]),
    ]
    if int(want["tags"]) > 0:
        checks += [
            ("vid", int(want["vid"]), got["vid"]),
            ("pcp", int(want["pcp"]), got["pcp"]),
            ("dei", int(want["dei"]), got["dei"]),
        ]
    if int(want["rtag"]):
        checks.append(("seq", int(want["seq"]), got["seq"]))
    if int(want["tags"]) > 1:
        checks.append(("inner_vid", int(want["inner_vid"]), got["inner_vid"]))
    checks.append(("ip", int(want["ip"]), got["ip"]))
    if int(want["ip"]) and got["ip"] == int(want["ip"]):
        address = ipaddress.IPv4Address if int(want["ip"]) == 4 else ipaddress.IPv6Address
        width = 32 if int(want["ip"]) == 4 else 128
        checks += [
            ("src_ip", address(int(want["src_ip"], 16) & ((1 << width) - 1)), got["src_ip"]),
            ("dst_ip", address(int(want["dst_ip"], 16) & ((1 << width) - 1)), got["dst_ip"]),
            ("dscp", int(want["dscp"]), got["dscp"]),
            ("protocol", int(want["protocol"]), got["protocol"]),
        ]
    if int(want["l4"]):
        checks += [
            ("src_port", int(want["src_port"]), got["src_port"]),
            ("dst_port", int(want["dst_port"]), got["dst_port"]),
        ]
    for name, exp, act in checks:
        if exp != act:
            problems.append("%s %s, expected %s" % (name, act, exp))
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dir", help="folder with tx_p<port>.pcap and expected.csv")
    parser.add_argument("--tshark", default=shutil.which("tshark") or "tshark")
    args = parser.parse_args()

    csv_path = os.path.join(args.dir, "expected.csv")
    if not os.path.isfile(csv_path) or not shutil.which(args.tshark):
        print("tshark_check: missing %s or tshark" % csv_path)
        return 2
    rows = expected_rows(csv_path)

    failures = 0
    frames_total = 0
    for port in range(NUM_PORTS):
        path = os.path.join(args.dir, "tx_p%d.pcap" % port)
        decoded = decode(args.tshark, path) if os.path.isfile(path) else []
        want = rows[port]
        frames_total += len(decoded)
        if len(decoded) != len(want):
            print("port %d: %d frames decoded, %d expected" % (port, len(decoded), len(want)))
            failures += 1
        for index, (w, g) in enumerate(zip(want, decoded)):
            for problem in compare(port, index, w, g):
                print("port %d frame %d: %s" % (port, index, problem))
                failures += 1

    print("tshark_check: %d frames, %d differences" % (frames_total, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
