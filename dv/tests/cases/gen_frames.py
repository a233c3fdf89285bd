#!/usr/bin/env python3
"""Write pcap files of mixed Ethernet traffic, one per ingress port, for the switch testbench.

The output is fixed by the seed, so a failing run can be repeated. Frames carry no FCS. With
--streams, a share of the frames belongs to streams of every identification method, and the
stream identification keys that the testbench inserts are written to a file, one per line:
method, MAC, VID, IPv6 flag, source and destination IP (hex), DSCP, protocol, ports and the
stream handle.
"""

import argparse
import os
import random
import socket
import sys

from scapy.all import (IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPv6, Packet, Raw,
                       ShortField, XShortEnumField, bind_layers, wrpcap)

ETH_TYPE_RTAG = 0xF1C1
ETH_TYPE_TEST = 0x88B5
MIN_LEN = 60
MAX_LEN = 1514
VLAN_TAG_BYTES = 4
RTAG_BYTES = 6
KINDS = ("raw", "ipv4_udp", "ipv4_tcp", "ipv4_options", "ipv4_fragment", "ipv6_udp", "ipv6_tcp")


class RTag(Packet):
    """Redundancy tag: reserved, sequence number, then the inner EtherType."""

    name = "RTag"
    fields_desc = [
        ShortField("reserved", 0),
        ShortField("seq", 0),
        XShortEnumField("type", 0, {0x0800: "IPv4", 0x86DD: "IPv6"}),
    ]


for lower in (Ether, Dot1Q, Dot1AD):
    bind_layers(lower, RTag, type=ETH_TYPE_RTAG)
bind_layers(RTag, IP, type=0x0800)
bind_layers(RTag, IPv6, type=0x86DD)

TYPE_OF = {Dot1Q: 0x8100, Dot1AD: 0x88A8, RTag: ETH_TYPE_RTAG}


def station(port, index):
    return "02:00:00:00:%02x:%02x" % (port, index)


# identification methods of ct_pkg::sid_method_e
METHOD_IP, METHOD_DEST, METHOD_SOURCE = 0, 1, 2

# stream handle, method, station index and VID of each kind of stream frame
STREAMS = {
    "null": (1, METHOD_DEST, 0, 10),
    "active": (2, METHOD_DEST, 1, 1),
    "source": (3, METHOD_SOURCE, 2, 20),
    "ipv4": (4, METHOD_IP, 3, 10),
    "ipv6": (5, METHOD_IP, 3, 1),
}
IPV4_FLOW = ("10.9.0.1", "10.9.0.2", 46, 5000, 6000)
IPV6_FLOW = ("fd09::1", "fd09::2", 34, 7000, 7001)


def mac_hex(text):
    return text.replace(":", "")


def ip_hex(text):
    if ":" in text:
        return socket.inet_pton(socket.AF_INET6, text).hex()
    return socket.inet_aton(text).hex()


def stream_keys(ports):
    """One key per stream kind and destination port; source keys belong to the sending port."""
    lines = []
    for port in range(ports):
        for kind, (handle, method, index, vid) in STREAMS.items():
            mac = mac_hex(station(port, index))
            if kind == "ipv4":
                src, dst, dscp, sport, dport = IPV4_FLOW
                lines.append("%d %s %d 0 %s %s %d 17 %d %d %d" % (
                    method, mac, vid, ip_hex(src), ip_hex(dst), dscp, sport, dport, handle))
            elif kind == "ipv6":
                src, dst, dscp, sport, dport = IPV6_FLOW
                lines.append("%d %s %d 1 %s %s %d 17 %d %d %d" % (
                    method, mac, vid, ip_hex(src), ip_hex(dst), dscp, sport, dport, handle))
            else:
                lines.append("%d %s %d 0 0 0 0 0 0 0 %d" % (method, mac, vid, handle))
    return lines


class Generator:
    def __init__(self, seed, ports, stations, vids, stream_share=0.0):
        self.rng = random.Random(seed)
        self.ports = ports
        self.stations = stations
        self.vids = vids
        self.stream_share = stream_share
        self.seq = 0

    def destination(self, port):
        roll = self.rng.random()
        if roll < 0.05:
            return "ff:ff:ff:ff:ff:ff"
        if roll < 0.10:
            return "01:00:5e:00:00:%02x" % self.rng.randrange(4)
        other = self.rng.choice([p for p in range(self.ports) if p != port] or [port])
        return station(other, self.rng.randrange(self.stations))

    def tags(self):
        """The VLAN tags and R-TAG that sit between the source address and the payload."""
        layers = []
        roll = self.rng.random()
        if roll < 0.30:
            pass
        elif roll < 0.70:
            layers.append(Dot1Q(prio=self.rng.randrange(8), id=self.rng.randrange(2),
                                vlan=self.rng.choice(self.vids)))
        elif roll < 0.80:
            layers.append(Dot1Q(prio=self.rng.randrange(8), id=0, vlan=0))
        else:
            layers.append(Dot1AD(prio=self.rng.randrange(8), id=0,
                                 vlan=self.rng.choice(self.vids)))
            layers.append(Dot1Q(prio=self.rng.randrange(8), id=0, vlan=self.rng.randrange(1, 4095)))
        if self.rng.random() < 0.15:
            layers.append(RTag(reserved=0, seq=self.seq & 0xFFFF))
            self.seq += 1
        return layers

    def l3(self, kind, size):
        """The payload after the last EtherType, and that EtherType."""
        dscp = self.rng.randrange(64)
        sport = self.rng.randrange(1024, 65536)
        dport = self.rng.choice((319, 320, 5000, 7000, 8080, self.rng.randrange(1024, 65536)))
        src4 = "10.0.%d.%d" % (self.rng.randrange(8), self.rng.randrange(1, 255))
        dst4 = "10.1.%d.%d" % (self.rng.randrange(8), self.rng.randrange(1, 255))
        src6 = "fd00::%x" % self.rng.randrange(1, 65536)
        dst6 = "fd00:1::%x" % self.rng.randrange(1, 65536)
        ident = self.rng.randrange(65536)
        if kind == "raw":
            return ETH_TYPE_TEST, Raw(bytes(self.rng.randrange(256) for _ in range(size)))
        if kind == "ipv4_udp":
            pkt = IP(src=src4, dst=dst4, tos=dscp << 2, id=ident) / UDP(sport=sport, dport=dport)
        elif kind == "ipv4_tcp":
            pkt = IP(src=src4, dst=dst4, tos=dscp << 2, id=ident) / TCP(sport=sport, dport=dport,
                                                                       seq=ident, flags="A")
        elif kind == "ipv4_options":
            words = self.rng.randrange(1, 11)
            options = b"\x01" * (4 * words - 1) + b"\x00"
            pkt = IP(src=src4, dst=dst4, tos=dscp << 2, id=ident, options=[Raw(options)])
            pkt = pkt / UDP(sport=sport, dport=dport)
        elif kind == "ipv4_fragment":
            pkt = IP(src=src4, dst=dst4, tos=dscp << 2, id=ident, proto=17,
                     frag=self.rng.randrange(1, 100))
        elif kind == "ipv6_udp":
            pkt = IPv6(src=src6, dst=dst6, tc=dscp << 2) / UDP(sport=sport, dport=dport)
        else:
            pkt = IPv6(src=src6, dst=dst6, tc=dscp << 2) / TCP(sport=sport, dport=dport,
                                                              seq=ident, flags="A")
        filler = max(0, size - len(pkt))
        pkt = pkt / Raw(bytes(self.rng.randrange(256) for _ in range(filler)))
        return (0x86DD if kind.startswith("ipv6") else 0x0800), pkt

    def stream_frame(self, port, size):
        """A frame that one of the keys of stream_keys() identifies, tagged with the key's VID."""
        kind = self.rng.choice(sorted(STREAMS))
        handle, method, index, vid = STREAMS[kind]
        other = self.rng.choice([p for p in range(self.ports) if p != port])
        dst = station(other, index)
        src = station(port, self.rng.randrange(self.stations))
        if method == METHOD_SOURCE:
            dst = self.destination(port)
            src = station(port, index)
        layers = [Dot1Q(prio=self.rng.randrange(8), vlan=vid)]
        if self.rng.random() < 0.3:
            layers.append(RTag(reserved=0, seq=self.seq & 0xFFFF))
            self.seq += 1
        header_len = 14 + sum(RTAG_BYTES if isinstance(l, RTag) else VLAN_TAG_BYTES for l in layers)
        if method == METHOD_IP:
            source, target, dscp, sport, dport = IPV4_FLOW if kind == "ipv4" else IPV6_FLOW
            if kind == "ipv4":
                body = IP(src=source, dst=target, tos=dscp << 2) / UDP(sport=sport, dport=dport)
                frame_type = 0x0800
            else:
                body = IPv6(src=source, dst=target, tc=dscp << 2) / UDP(sport=sport, dport=dport)
                frame_type = 0x86DD
            filler = max(0, size - header_len - len(body))
            body = body / Raw(bytes(self.rng.randrange(256) for _ in range(filler)))
        else:
            frame_type, body = self.l3(self.rng.choice(KINDS), max(0, size - header_len))
        return src, dst, layers, frame_type, body

    def frame(self, port, index):
        size = self.rng.choice((MIN_LEN, MIN_LEN, 64, 128, 256, 512, 1024, MAX_LEN,
                                self.rng.randrange(MIN_LEN, MAX_LEN + 1)))
        if self.stream_share and self.rng.random() < self.stream_share:
            src, dst, layers, frame_type, body = self.stream_frame(port, size)
            return self.assemble(src, dst, layers, frame_type, body, index)
        kind = self.rng.choice(KINDS)
        src = station(port, self.rng.randrange(self.stations))
        layers = self.tags()
        header_len = 14 + sum(RTAG_BYTES if isinstance(l, RTag) else VLAN_TAG_BYTES for l in layers)
        frame_type, body = self.l3(kind, max(0, size - header_len))
        return self.assemble(src, self.destination(port), layers, frame_type, body, index)

    def assemble(self, src, dst, layers, frame_type, body, index):
        # each header names the one after it
        types = [TYPE_OF[l.__class__] for l in layers] + [frame_type]
        pkt = Ether(dst=dst, src=src, type=types[0])
        for layer, next_type in zip(layers, types[1:]):
            layer.type = next_type
            pkt = pkt / layer
        data = bytes(pkt / body)
        if len(data) < MIN_LEN:
            data += bytes(MIN_LEN - len(data))
        out = Ether(data[:MAX_LEN])
        out.time = index * 1e-6
        return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="folder for the pcap files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200, help="frames per port")
    parser.add_argument("--ports", type=int, default=8)
    parser.add_argument("--stations", type=int, default=4, help="source addresses per port")
    parser.add_argument("--vids", default="1,10,20", help="VIDs used in tags")
    parser.add_argument("--streams", help="write the stream keys to this file and send stream frames")
    parser.add_argument("--stream-share", type=float, default=0.3, help="share of stream frames")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    vids = [int(v) for v in args.vids.split(",")]
    gen = Generator(args.seed, args.ports, args.stations, vids,
                    args.stream_share if args.streams else 0.0)
    if args.streams:
        with open(args.streams, "w") as handle:
            handle.write("\n".join(stream_keys(args.ports)) + "\n")
    for port in range(args.ports):
        frames = [gen.frame(port, i) for i in range(args.count)]
        path = os.path.join(args.out, "in_p%d.pcap" % port)
        wrpcap(path, frames)
        print("%s: %d frames" % (path, len(frames)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
