#!/usr/bin/env python3
"""Traffic of the receive limit and parser field cases of the top-level testbench."""

import argparse
import os
import sys

from scapy.layers.inet import GRE, ICMP, IP, TCP, UDP
from scapy.layers.inet6 import IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_sys_traffic import ether, frame_bytes, write_pcap  # noqa: E402

LOCAL_ETHER_TYPE = 0x88B5


def pattern(size, seed):
    return bytes((seed * 7 + i * 13 + (i >> 8)) & 0xFF for i in range(size))


def local_frame(size, seed):
    """A frame of the local experimental EtherType, exactly size bytes long."""
    frame = bytes(Ether(src="02:00:00:00:10:01", dst="02:4b:4e:00:00:01", type=LOCAL_ETHER_TYPE)) + pattern(size - 14, seed)
    assert len(frame) == size
    return frame


def udp_sized(size, index):
    """An IPv4 UDP frame exactly size bytes long."""
    packet = ether() / IP(src="10.5.0.1", dst="10.6.0.%d" % (index + 1)) / UDP(sport=4000 + index, dport=53)
    frame = bytes(packet / Raw(pattern(size - 42, index)))
    assert len(frame) == size
    return frame


def long_frames():
    """Long frames that meet a MAX_FRAME change: two of 3,000 bytes and one of 1,500."""
    return [local_frame(3000, 1), local_frame(3000, 2), local_frame(1500, 3)]


def ordinary():
    """Frames below 1,000 bytes that pass under either limit."""
    frames = []
    for index, size in enumerate([60, 64, 128, 300, 640, 999, 61, 900]):
        if index % 3 == 2:
            frames.append(local_frame(size, 10 + index))
        else:
            frames.append(udp_sized(size, index))
    return frames


def edges():
    """Frames at and past the two limits: 1,000, 1,001, 9,216 and 9,217 bytes, then 1,500 and 4,000."""
    return [udp_sized(size, 20 + index) for index, size in enumerate([1000, 1001, 9216, 9217, 1500, 4000])]


def ipv6_tcp(vlan, extensions, seed):
    packet = Ether(src="02:00:00:00:10:01", dst="02:4b:4e:00:00:01")
    if vlan:
        packet = packet / Dot1Q(vlan=vlan, prio=5)
    packet = packet / IPv6(src="2001:db8:a:b::%x" % (0x1000 + seed), dst="2001:db8:fe:dc::%x" % (0x2000 + seed),
                           hlim=37 + seed, tc=0xB8 - seed)
    for header in extensions:
        packet = packet / header
    packet = packet / TCP(sport=1234 + seed, dport=443, flags="PA", seq=0x10203040 + seed) / Raw(pattern(40, seed))
    return frame_bytes(packet)


def extensions():
    """IPv6 TCP with three 8-byte extension headers (code 12), and two as a control."""
    three = [IPv6ExtHdrHopByHop(), IPv6ExtHdrDestOpt(), IPv6ExtHdrRouting(addresses=[])]
    frames = [ipv6_tcp(0, three, 1), ipv6_tcp(300, three, 2), ipv6_tcp(0, three[:2], 3), ipv6_tcp(0, three, 4)]
    for frame in frames:
        assert frame[14 + 4 * (frame[12] == 0x81) + 40 + 1] == 0
    return frames


def icmp_echo():
    """ICMP echo requests and replies over IPv4, most with a correct checksum and two without."""
    frames = []
    for index, (kind, size) in enumerate([(8, 0), (0, 0), (8, 56), (0, 56), (8, 1), (0, 33), (8, 1400), (0, 200)]):
        packet = ether() / IP(src="10.7.0.%d" % (index + 1), dst="10.8.0.9", ttl=30 + index) / \
            ICMP(type=kind, id=0x4100 + index, seq=index) / Raw(pattern(size, index))
        frames.append(frame_bytes(packet))
    for index in (2, 5):
        wrong = bytearray(frames[index])
        wrong[36] ^= 0x5A
        frames.append(bytes(wrong))
    return frames


def gre():
    """IPv4 GRE, plain and VLAN-tagged, a non-first fragment, ESP, and TCP and UDP controls."""
    inner = IP(src="192.0.2.1", dst="192.0.2.2") / UDP(sport=7, dport=9) / Raw(pattern(30, 5))
    return [
        frame_bytes(ether() / IP(src="10.9.0.1", dst="10.9.0.2", ttl=21, tos=0x28) / GRE() / inner),
        frame_bytes(Ether(src="02:00:00:00:10:01", dst="02:4b:4e:00:00:01") / Dot1Q(vlan=77) /
                    IP(src="10.9.0.3", dst="10.9.0.4", ttl=22) / GRE() / inner),
        frame_bytes(ether() / IP(src="10.9.0.5", dst="10.9.0.6", proto=17, frag=100) / Raw(pattern(40, 6))),
        frame_bytes(ether() / IP(src="10.9.0.7", dst="10.9.0.8", proto=50) / Raw(pattern(64, 7))),
        frame_bytes(ether() / IP(src="10.9.1.1", dst="10.9.1.2") / TCP(sport=80, dport=8080, flags="A") / Raw(pattern(20, 8))),
        frame_bytes(ether() / IP(src="10.9.1.3", dst="10.9.1.4") / UDP(sport=53, dport=5353) / Raw(pattern(20, 9))),
    ]


def tcp_end():
    """IPv4 TCP of new flows, 94 bytes each, with SYNs, ACKs and wrong checksums. The flows of each
    address pair differ only in one port."""
    flows = []
    for index, sport in enumerate([50000, 50001, 50002]):
        flows.append(("10.40.0.1", "10.41.0.1", sport, 443, ["S", "A", "A!", "A"], index))
    for index, dport in enumerate([80, 8080, 8443]):
        flows.append(("10.40.0.2", "10.41.0.2", 51000, dport, ["S", "A!", "A", "A"], 3 + index))
    for index, sport in enumerate([52000, 52001]):
        flows.append(("10.40.0.3", "10.41.0.3", sport, 22, ["S!", "A", "A!"], 6 + index))
    for index, sport in enumerate([53000, 53001]):
        flows.append(("10.40.0.4", "10.41.0.4", sport, 25, ["A", "A!"], 8 + index))

    # Take the flows in turns, so that flows that differ only in a port follow each other
    frames = []
    for turn in range(max(len(flow[4]) for flow in flows)):
        for src, dst, sport, dport, steps, seed in flows:
            if turn >= len(steps):
                continue
            flags = 0x02 if steps[turn][0] == "S" else 0x10
            seq = 0x01000000 * (seed + 1) + 40 * turn
            packet = ether() / IP(src=src, dst=dst) / TCP(sport=sport, dport=dport, flags=flags, seq=seq) / \
                Raw(pattern(40, seed + turn))
            frame = bytearray(frame_bytes(packet))
            assert len(frame) == 94

            # Change one byte of the TCP checksum
            if steps[turn].endswith("!"):
                frame[50 + turn % 2] ^= 0x5A
            frames.append(bytes(frame))
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output folder")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print(f"writing receive limit and parser field traffic to {args.out}")
    for name, builder in [("frames_long", long_frames), ("frames_ordinary", ordinary), ("frames_edges", edges),
                          ("frames_ext", extensions), ("frames_icmp", icmp_echo), ("frames_gre", gre),
                          ("frames_tcp_end", tcp_end)]:
        write_pcap(os.path.join(args.out, name + ".pcap"), builder())
    return 0


if __name__ == "__main__":
    sys.exit(main())
