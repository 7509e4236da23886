#!/usr/bin/env python3
"""Traffic of the host path and control cases of the top-level testbench."""

import argparse
import os
import random
import sys

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Ether
from scapy.packet import Raw

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_sys_traffic import HOST, ether, frame_bytes, udp_frame, write_pcap  # noqa: E402

# Destinations that the forwarding application routes, and some that it punts
ROUTED = ["10.1.2.3", "20.0.0.9", "100.64.1.1", "172.16.5.5", "192.168.1.20", "198.51.100.7",
          "203.0.113.9", "1.1.1.1", "8.8.8.8", "9.9.9.9"]
UNROUTED = ["11.0.0.1", "50.5.5.5", "77.7.7.7"]


def routed_frame(rng, index, size):
    return udp_frame("10.9.8.7", rng.choice(ROUTED), 1000 + index % 5000, 53, payload=size)


def host_bound_frame(rng, index, size):
    """A frame that the forwarding application punts: unrouted IPv4, IPv6 or ARP."""
    kind = rng.random()
    if kind < 0.5:
        return udp_frame("10.9.8.7", rng.choice(UNROUTED), 3000 + index % 1000, 53, payload=size)
    if kind < 0.9:
        packet = ether() / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP(sport=5, dport=6) / \
            Raw(bytes((index + i) & 0xFF for i in range(size)))
        return frame_bytes(packet)
    return frame_bytes(Ether(src=HOST, dst="ff:ff:ff:ff:ff:ff") / ARP(psrc="10.0.0.1", pdst="10.0.0.2"))


def mac_routed(rng):
    """Routed IPv4 frames only, some of them expiring, so no output goes to the host."""
    frames = []
    for index in range(240):
        size = rng.choice([18, 18, 100, 300, 700, 1400])
        ttl = 1 if rng.random() < 0.05 else 64
        if rng.random() < 0.2:
            packet = ether() / IP(src="10.9.8.7", dst=rng.choice(ROUTED), ttl=ttl) / \
                TCP(sport=2000 + index, dport=80, flags="A") / Raw(bytes(size))
            frames.append(frame_bytes(packet))
        else:
            frames.append(udp_frame("10.9.8.7", rng.choice(ROUTED), 1000 + index, 53, payload=size, ttl=ttl))
    return frames


def inject_routed(rng):
    """Routed frames for the inject stream, from a source address of their own."""
    frames = []
    for index in range(120):
        size = rng.choice([18, 100, 300, 700, 1400])
        frames.append(udp_frame("10.7.7.7", rng.choice(ROUTED), 6000 + index, 53, payload=size))
    return frames


def inject(rng):
    """Frames for the inject stream, every one of them punted back to the host."""
    return [host_bound_frame(rng, index, rng.choice([18, 60, 200, 600, 1200])) for index in range(120)]


def punts(rng):
    """Long punted frames between routed ones, to fill the punt queue behind a slow host."""
    frames = []
    for index in range(240):
        if rng.random() < 0.5:
            frames.append(host_bound_frame(rng, index, rng.choice([900, 1200, 1400])))
        else:
            frames.append(routed_frame(rng, index, rng.choice([18, 300])))
    return frames


def full_rate(rng):
    """Frames of 256 bytes at line rate, one in eight punted."""
    frames = []
    for index in range(480):
        if index % 8 == 7:
            frames.append(udp_frame("10.9.8.7", rng.choice(UNROUTED), 3000 + index, 53, payload=214))
        else:
            frames.append(routed_frame(rng, index, 214))
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output folder")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print(f"writing host path traffic to {args.out}")
    for name, builder, seed in [("host_mac_routed", mac_routed, 31), ("host_inject", inject, 32),
                                ("host_punts", punts, 33), ("host_full_rate", full_rate, 34),
                                ("host_inject_routed", inject_routed, 35)]:
        write_pcap(os.path.join(args.out, name + ".pcap"), builder(random.Random(seed)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
