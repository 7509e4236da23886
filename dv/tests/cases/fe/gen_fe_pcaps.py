#!/usr/bin/env python3
"""Front-end test frames for the receive and parser testbench."""

import argparse
import os
import random
import struct
import sys
from socket import AF_INET6, inet_pton

from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption_EOL, IPOption_NOP
from scapy.layers.inet6 import (
    ICMPv6EchoReply,
    ICMPv6EchoRequest,
    ICMPv6ND_NS,
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
)
from scapy.layers.inet6 import PadN
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

GENERATOR = "dv/tests/cases/fe/gen_fe_pcaps.py"
PAD_BYTE = 0xA5
MIN_FRAME = 60

MAC_A = "02:00:00:00:00:01"
MAC_B = "02:00:00:00:00:02"
V4_LOW = "10.0.0.1"
V4_HIGH = "192.168.7.9"
V6_LOW = "2001:db8::1"
V6_HIGH = "2001:db8:ffff::9"
V6_ROUTE = "2001:db8:eeee::5"

CLASS = {
    "other": 0,
    "v4tcp": 1,
    "v4udp": 2,
    "v4icmp": 3,
    "v4other": 4,
    "v6tcp": 5,
    "v6udp": 6,
    "v6icmp": 7,
    "v6other": 8,
    "malformed": 9,
    "arp": 10,
}

MALFORMED = {
    "L2_TRUNC": 1,
    "VLAN_DEPTH": 2,
    "IPV4_TRUNC": 3,
    "IPV4_VERSION": 4,
    "IPV4_IHL": 5,
    "IPV4_CSUM": 6,
    "IPV4_LEN_LONG": 7,
    "IPV4_LEN_SHORT": 8,
    "IPV6_TRUNC": 9,
    "IPV6_VERSION": 10,
    "IPV6_LEN_LONG": 11,
    "IPV6_EXT_DEPTH": 12,
    "IPV6_EXT_TRUNC": 13,
    "TCP_TRUNC": 14,
    "TCP_OFFSET": 15,
    "UDP_TRUNC": 16,
    "UDP_LEN": 17,
    "ICMP_TRUNC": 18,
    "L4_CSUM": 19,
    "BEYOND_WINDOW": 20,
}


L4_CODES = ("TCP_TRUNC", "TCP_OFFSET", "UDP_TRUNC", "UDP_LEN", "ICMP_TRUNC", "L4_CSUM")


def ether_type(frame):
    """EtherType after up to two VLAN tags, and the L3 offset."""
    frame = frame + bytes(64)
    offset = 12
    for _ in range(2):
        if struct.unpack(">H", frame[offset : offset + 2])[0] not in (0x8100, 0x88A8):
            break
        offset += 4
    return struct.unpack(">H", frame[offset : offset + 2])[0], offset + 2


def key_of_ether(frame):
    return {0x0800: 1, 0x86DD: 2}.get(ether_type(frame)[0], 0)


def sum_end(frame):
    """Where the descriptor's frame sum stops: the L3 end if it is inside the frame."""
    kind, l3 = ether_type(frame)
    padded = frame + bytes(64)
    end = len(frame)
    if kind == 0x0800:
        end = l3 + struct.unpack(">H", padded[l3 + 2 : l3 + 4])[0]
    elif kind == 0x86DD:
        end = l3 + 40 + struct.unpack(">H", padded[l3 + 4 : l3 + 6])[0]
    return min(end, len(frame)) if end <= len(frame) else len(frame)


class Case:
    def __init__(self, name, frame, code=0, klass=None, expect=None, key=None):
        self.name = name
        self.frame = frame
        self.code = code
        self.klass = CLASS["malformed"] if code else klass
        self.expect = expect or {}
        self.key = key
        if key is None:
            # Key type with action 0: the IP chain passed and the packet is not a later fragment
            if code == 0:
                self.key = 1 if 1 <= klass <= 4 else 2 if 5 <= klass <= 8 else 0
            elif code in [MALFORMED[name] for name in L4_CODES]:
                self.key = key_of_ether(frame)
            else:
                self.key = 0
        self.sum_end = sum_end(frame)


def pad(data, size=MIN_FRAME):
    if len(data) < size:
        data += bytes([PAD_BYTE]) * (size - len(data))
    return data


def frame_of(packet, size=MIN_FRAME):
    return pad(bytes(packet), size)


def l2(tags=()):
    """Ethernet header followed by a list of (tpid, vid) tags."""
    packet = Ether(dst=MAC_B, src=MAC_A)
    for tpid, vid in tags:
        if tpid == 0x88A8:
            packet = packet / Dot1AD(vlan=vid, prio=vid & 7)
        else:
            packet = packet / Dot1Q(vlan=vid, prio=vid & 7)
    return packet


def expect_fields(packet, vlans, klass):
    """Independent expectations read back from the scapy layers."""
    packet = Ether(bytes(packet))
    expect = {"vlans": vlans}
    l3 = 14 + 4 * vlans
    if packet.haslayer(IP):
        ip = packet[IP]
        expect["l3"] = l3
        expect["proto"] = ip.proto
        l4 = l3 + 4 * ip.ihl
    elif packet.haslayer(IPv6):
        expect["l3"] = l3
        l4 = l3 + 40
        layer = packet[IPv6].payload
        proto = packet[IPv6].nh
        while proto in (0, 43, 44, 60):
            size = len(bytes(layer)) - len(bytes(layer.payload))
            l4 += size
            proto = layer.nh
            layer = layer.payload
        expect["proto"] = proto
    else:
        return expect
    if klass in (CLASS["v4tcp"], CLASS["v6tcp"]):
        expect.update(l4=l4, sport=packet[TCP].sport, dport=packet[TCP].dport)
    elif klass in (CLASS["v4udp"], CLASS["v6udp"]):
        expect.update(l4=l4, sport=packet[UDP].sport, dport=packet[UDP].dport)
    elif klass in (CLASS["v4icmp"], CLASS["v6icmp"]):
        expect["l4"] = l4
    return expect


def clean(name, packet, klass, vlans=0, size=MIN_FRAME, key=None, trailer=0):
    frame = frame_of(packet, size) + trailer_bytes(trailer)
    return Case(name, frame, 0, CLASS[klass], expect_fields(packet, vlans, CLASS[klass]), key)


def bad(name, frame, code, key=None):
    if key is None and code == "BEYOND_WINDOW":
        key = key_of_ether(frame)
    return Case(name, frame, MALFORMED[code], key=key)


def trailer_bytes(count):
    """Bytes after the L3 end that no sum over the L3 packet may include."""
    return bytes((37 * i + 11) & 0xFF for i in range(count))


def ones_sum(data):
    if len(data) % 2:
        data += b"\0"
    total = 0
    for i in range(0, len(data), 2):
        total += data[i] << 8 | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def set_v6_l4_checksum(data, l4, nh, dst, offset):
    """Write the L4 checksum over a pseudo-header with the given destination."""
    data = bytearray(data)
    src = data[22:38]
    length = len(data) - l4
    data[l4 + offset : l4 + offset + 2] = b"\0\0"
    pseudo = bytes(src) + inet_pton(AF_INET6, dst) + struct.pack(">IxxxB", length, nh)
    data[l4 + offset : l4 + offset + 2] = struct.pack(">H", ~ones_sum(pseudo + bytes(data[l4:])) & 0xFFFF)
    return bytes(data)


def with_ipv4_checksum(data, l3):
    """Recompute the IPv4 header checksum after raw edits."""
    data = bytearray(data)
    ihl = data[l3] & 0xF
    data[l3 + 10 : l3 + 12] = b"\0\0"
    total = 0
    for i in range(l3, l3 + 4 * max(ihl, 5), 2):
        total += data[i] << 8 | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    data[l3 + 10 : l3 + 12] = struct.pack(">H", ~total & 0xFFFF)
    return bytes(data)


def hop_by_hop(size, nh=None):
    """Hop-by-Hop header of the given size in bytes (a multiple of 8)."""
    header = IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\0" * (size - 4))])
    if nh is not None:
        header.nh = nh
    return header


def dest_opts(size):
    return IPv6ExtHdrDestOpt(options=[PadN(optdata=b"\0" * (size - 4))])


def tcp(sport=40000, dport=80, flags="S", seq=0x12345678, **kw):
    return TCP(sport=sport, dport=dport, flags=flags, seq=seq, **kw)


# Clean traffic
def clean_cases():
    cases = [
        clean("v4_tcp_syn", l2() / IP(src=V4_LOW, dst=V4_HIGH, ttl=64, tos=0x28) / tcp(), "v4tcp"),
        clean("v4_tcp_ack_reverse", l2() / IP(src=V4_HIGH, dst=V4_LOW, ttl=3) / tcp(80, 40000, "A", 77) / Raw(b"x" * 30), "v4tcp"),
        clean("v4_tcp_same_addr", l2() / IP(src=V4_LOW, dst=V4_LOW) / tcp(5000, 4000, "PA"), "v4tcp"),
        clean("v4_udp", l2() / IP(src=V4_LOW, dst=V4_HIGH) / UDP(sport=5353, dport=53) / Raw(b"q" * 20), "v4udp"),
        clean("v4_udp_reverse", l2() / IP(src=V4_HIGH, dst=V4_LOW) / UDP(sport=53, dport=5353) / Raw(b"r" * 100), "v4udp", size=0),
        clean("v4_udp_zero_sum", l2() / IP(src=V4_LOW, dst=V4_HIGH) / UDP(sport=1, dport=2, chksum=0) / Raw(b"z" * 10), "v4udp"),
        clean("v4_icmp_echo_req", l2() / IP(src=V4_LOW, dst=V4_HIGH) / ICMP(type=8, id=0x4242, seq=1), "v4icmp"),
        clean("v4_icmp_echo_rep", l2() / IP(src=V4_HIGH, dst=V4_LOW) / ICMP(type=0, id=0x4242, seq=1), "v4icmp"),
        clean("v4_icmp_unreach", l2() / IP(src=V4_LOW, dst=V4_HIGH) / ICMP(type=3, code=1) / Raw(b"\0" * 28), "v4icmp"),
        clean("v4_gre", l2() / IP(src=V4_LOW, dst=V4_HIGH, proto=47) / Raw(b"\0\0\x08\0" + b"g" * 20), "v4other"),
        clean("v6_tcp", l2() / IPv6(src=V6_LOW, dst=V6_HIGH, tc=0xB8, hlim=17) / tcp(1234, 443, "S"), "v6tcp"),
        clean("v6_tcp_reverse", l2() / IPv6(src=V6_HIGH, dst=V6_LOW) / tcp(443, 1234, "SA", 99) / Raw(b"d" * 64), "v6tcp", size=0),
        clean("v6_udp", l2() / IPv6(src=V6_LOW, dst=V6_HIGH) / UDP(sport=546, dport=547) / Raw(b"u" * 8), "v6udp"),
        clean("v6_icmp_echo_req", l2() / IPv6(src=V6_LOW, dst=V6_HIGH) / ICMPv6EchoRequest(id=0x1111, seq=3), "v6icmp"),
        clean("v6_icmp_echo_rep", l2() / IPv6(src=V6_HIGH, dst=V6_LOW) / ICMPv6EchoReply(id=0x1111, seq=3), "v6icmp"),
        clean("v6_icmp_ns", l2() / IPv6(src=V6_LOW, dst=V6_HIGH) / ICMPv6ND_NS(tgt=V6_HIGH), "v6icmp"),
        clean("v6_no_next", l2() / IPv6(src=V6_LOW, dst=V6_HIGH, nh=59), "v6other"),
        clean("arp_request", l2() / ARP(psrc=V4_LOW, pdst=V4_HIGH), "arp"),
        clean("lldp_other", Ether(dst=MAC_B, src=MAC_A, type=0x88CC) / Raw(b"\x02\x07" + b"l" * 40), "other"),
        clean("mpls_other", Ether(dst=MAC_B, src=MAC_A, type=0x8847) / Raw(b"\x00\x01\x41\x40" + b"m" * 40), "other"),
        clean("v4_icmp_bad_sum", l2() / IP(src=V4_LOW, dst=V4_HIGH) / ICMP(type=8, id=7, chksum=0x1234), "v4icmp"),
    ]
    return cases


# VLAN stacks
def vlan_cases():
    cases = []
    stacks = [
        ((), 0),
        (((0x8100, 100),), 1),
        (((0x88A8, 200),), 1),
        (((0x88A8, 300), (0x8100, 301)), 2),
        (((0x8100, 5), (0x8100, 4094)), 2),
    ]
    for tags, depth in stacks:
        label = "_".join(f"{tpid:04x}" for tpid, _ in tags) or "untagged"
        cases.append(clean(f"vlan_{label}_v4_tcp", l2(tags) / IP(src=V4_HIGH, dst=V4_LOW) / tcp(), "v4tcp", depth))
        cases.append(clean(f"vlan_{label}_v6_udp", l2(tags) / IPv6(src=V6_LOW, dst=V6_HIGH) / UDP(sport=7, dport=9), "v6udp", depth))
        cases.append(clean(f"vlan_{label}_arp", l2(tags) / ARP(), "arp", depth))
    for tags in (((0x8100, 1), (0x8100, 2), (0x8100, 3)), ((0x88A8, 1), (0x8100, 2), (0x8100, 3))):
        cases.append(bad("vlan_three_tags", frame_of(l2(tags) / IP() / tcp()), "VLAN_DEPTH"))
    return cases


# IPv6 extension chains
def ipv6_ext_cases():
    base = lambda: l2() / IPv6(src=V6_LOW, dst=V6_HIGH)
    chains = [
        ("none", []),
        ("hbh", [hop_by_hop(8)]),
        ("routing", [IPv6ExtHdrRouting()]),
        ("dest", [dest_opts(16)]),
        ("fragment_first", [IPv6ExtHdrFragment(offset=0, m=1, id=5)]),
        ("hbh_dest", [hop_by_hop(8), dest_opts(8)]),
        ("hbh_routing", [hop_by_hop(16), IPv6ExtHdrRouting()]),
    ]
    cases = []
    for label, chain in chains:
        packet = base()
        for header in chain:
            packet = packet / header
        cases.append(clean(f"v6ext_{label}_tcp", packet / tcp(3333, 22, "S"), "v6tcp"))
        packet = base()
        for header in chain:
            packet = packet / header
        cases.append(clean(f"v6ext_{label}_udp", packet / UDP(sport=3333, dport=4444) / Raw(b"e" * 12), "v6udp"))
    three = base() / hop_by_hop(8) / dest_opts(8) / IPv6ExtHdrRouting() / tcp()
    cases.append(bad("v6ext_three", frame_of(three), "IPV6_EXT_DEPTH"))
    three = base() / IPv6ExtHdrRouting() / IPv6ExtHdrRouting() / IPv6ExtHdrFragment(m=1) / UDP()
    cases.append(bad("v6ext_three_frag", frame_of(three), "IPV6_EXT_DEPTH"))
    later = base() / IPv6ExtHdrFragment(offset=10, m=1, id=5, nh=6) / Raw(b"f" * 40)
    cases.append(clean("v6_fragment_later", later, "v6other", key=0))
    return cases


# IPv4 options and fragments
def ipv4_cases():
    cases = []
    for words in (1, 2, 10):
        options = [IPOption_NOP()] * (4 * words - 1) + [IPOption_EOL()]
        packet = l2() / IP(src=V4_LOW, dst=V4_HIGH, options=options) / tcp()
        cases.append(clean(f"v4_options_{words}", packet, "v4tcp"))
    options = [IPOption_NOP()] * 39 + [IPOption_EOL()]
    packet = l2(((0x88A8, 10), (0x8100, 20))) / IP(src=V4_LOW, dst=V4_HIGH, options=options) / UDP(sport=9, dport=10)
    cases.append(clean("v4_options_10_vlan2", packet, "v4udp", 2))
    first = l2() / IP(src=V4_LOW, dst=V4_HIGH, flags="MF", frag=0, id=9) / tcp(6000, 7000) / Raw(b"p" * 16)
    cases.append(clean("v4_fragment_first", first, "v4tcp"))
    first_bad = l2() / IP(src=V4_LOW, dst=V4_HIGH, flags="MF", frag=0, id=9) / tcp(6000, 7000, chksum=0xBEEF)
    cases.append(clean("v4_fragment_first_bad_l4", first_bad, "v4tcp"))
    middle = l2() / IP(src=V4_LOW, dst=V4_HIGH, flags="MF", frag=5, id=9, proto=6) / Raw(b"m" * 24)
    cases.append(clean("v4_fragment_middle", middle, "v4other", key=0))
    last = l2() / IP(src=V4_LOW, dst=V4_HIGH, frag=8, id=9, proto=17) / Raw(b"l" * 8)
    cases.append(clean("v4_fragment_last", last, "v4other", key=0))
    return cases


# Malformed codes that fit minimum frames
def malformed_cases():
    cases = []
    v4 = lambda **kw: IP(src=V4_LOW, dst=V4_HIGH, **kw)
    v6 = lambda **kw: IPv6(src=V6_LOW, dst=V6_HIGH, **kw)

    # IPv4 header
    data = bytes(l2() / v4(options=[]) / tcp())
    trunc = bytearray(data)
    trunc[14] = 0x4F
    cases.append(bad("v4_ihl15_truncated", pad(bytes(trunc)), "IPV4_TRUNC"))
    version = bytearray(data)
    version[14] = 0x55
    cases.append(bad("v4_version5", pad(with_ipv4_checksum(version, 14)), "IPV4_VERSION"))
    version[14] = 0x65
    cases.append(bad("v4_version6_bad_sum", pad(bytes(version)), "IPV4_VERSION"))
    ihl = bytearray(data)
    ihl[14] = 0x44
    cases.append(bad("v4_ihl4", pad(with_ipv4_checksum(ihl, 14)), "IPV4_IHL"))
    cases.append(bad("v4_bad_header_sum", frame_of(l2() / v4(chksum=0x1111) / tcp()), "IPV4_CSUM"))
    cases.append(bad("v4_bad_sum_and_long", frame_of(l2() / v4(chksum=0x2222, len=400) / tcp()), "IPV4_CSUM"))
    cases.append(bad("v4_len_long", frame_of(l2() / v4(len=47) / tcp()), "IPV4_LEN_LONG"))
    cases.append(bad("v4_len_short", frame_of(l2() / v4(len=19) / tcp()), "IPV4_LEN_SHORT"))

    # IPv6 header
    six = bytearray(bytes(l2() / v6() / tcp()))
    six[14] = 0x40
    cases.append(bad("v6_version4", bytes(six), "IPV6_VERSION"))
    six[18:20] = struct.pack(">H", 500)
    cases.append(bad("v6_version4_len_long", bytes(six), "IPV6_VERSION"))
    cases.append(bad("v6_len_long", frame_of(l2() / v6(plen=40) / tcp()), "IPV6_LEN_LONG"))
    long_hbh = bytes(l2() / v6() / hop_by_hop(8) / tcp())
    long_hbh = bytearray(pad(long_hbh, 100))
    long_hbh[55] = 7
    cases.append(bad("v6_ext_truncated", bytes(long_hbh), "IPV6_EXT_TRUNC"))

    # L4 headers
    cases.append(bad("v4_tcp_truncated", frame_of(l2() / v4(proto=6) / Raw(b"\x9c\x40\x00\x50" + b"t" * 8)), "TCP_TRUNC"))
    cases.append(bad("v6_tcp_truncated", frame_of(l2() / v6(nh=6) / Raw(b"t" * 19)), "TCP_TRUNC"))
    cases.append(bad("v4_tcp_offset_low", frame_of(l2() / v4() / tcp(dataofs=4)), "TCP_OFFSET"))
    cases.append(bad("v4_tcp_offset_high", frame_of(l2() / v4() / tcp(dataofs=8) / Raw(b"o" * 8)), "TCP_OFFSET"))
    cases.append(bad("v4_tcp_offset_bad_sum", frame_of(l2() / v4() / tcp(dataofs=15, chksum=1)), "TCP_OFFSET"))
    cases.append(bad("v4_udp_truncated", frame_of(l2() / v4(proto=17) / Raw(b"\0\x35\0\x35\0\x08")), "UDP_TRUNC"))
    cases.append(bad("v4_udp_len_low", frame_of(l2() / v4() / UDP(len=7) / Raw(b"u" * 4)), "UDP_LEN"))
    cases.append(bad("v6_udp_len_high", frame_of(l2() / v6() / UDP(len=40) / Raw(b"u" * 4)), "UDP_LEN"))
    cases.append(bad("v4_icmp_truncated", frame_of(l2() / v4(proto=1) / Raw(b"\x08\0\0\0\0\x01")), "ICMP_TRUNC"))
    cases.append(bad("v6_icmp_truncated", frame_of(l2() / v6(nh=58) / Raw(b"\x80\0\0\0")), "ICMP_TRUNC"))
    return cases


# Bad checksums
def checksum_cases():
    v4 = IP(src=V4_LOW, dst=V4_HIGH)
    v6 = IPv6(src=V6_LOW, dst=V6_HIGH)
    return [
        bad("v4_tcp_bad_sum", frame_of(l2() / v4 / tcp(chksum=0x0BAD)), "L4_CSUM"),
        bad("v4_udp_bad_sum", frame_of(l2() / v4 / UDP(sport=1, dport=2, chksum=0x0BAD)), "L4_CSUM"),
        bad("v6_tcp_bad_sum", frame_of(l2() / v6 / tcp(chksum=0x0BAD)), "L4_CSUM"),
        bad("v6_udp_bad_sum", frame_of(l2() / v6 / UDP(chksum=0x0BAD)), "L4_CSUM"),
        bad("v6_icmp_bad_sum", frame_of(l2() / v6 / ICMPv6EchoRequest(id=1, cksum=0x0BAD)), "L4_CSUM"),
        bad("v4_long_tcp_bad_sum", frame_of(l2() / v4 / tcp(chksum=0x0BAD) / Raw(b"b" * 300)), "L4_CSUM"),
        bad("v4_bad_header_sum_tcp", frame_of(l2() / IP(src=V4_LOW, dst=V4_HIGH, chksum=3) / tcp()), "IPV4_CSUM"),
        clean("v6_udp_zero_sum", l2() / v6 / UDP(sport=1, dport=2, chksum=0), "v6udp"),
        clean("trailer_v4_tcp_good_sum", l2() / v4 / tcp() / Raw(b"t" * 100), "v4tcp", size=220),
        bad("trailer_v4_tcp_bad_sum", frame_of(l2() / v4 / tcp(chksum=0x0BAD) / Raw(b"t" * 100), 220), "L4_CSUM"),
        bad("trailer_v6_udp_bad_sum", frame_of(l2() / v6 / UDP(chksum=0x0BAD) / Raw(b"t" * 90), 200), "L4_CSUM"),
        clean("long_options_tcp", l2() / IPv6(src=V6_LOW, dst=V6_HIGH) / hop_by_hop(40) / tcp(options=[("NOP", None)] * 20) / Raw(b"o" * 10), "v6tcp"),
    ]


# Padded minimum frames with short IP lengths
def padding_cases():
    v4 = IP(src=V4_LOW, dst=V4_HIGH)
    return [
        clean("pad_v4_udp_empty", l2() / v4 / UDP(sport=100, dport=200), "v4udp"),
        clean("pad_v4_udp_3", l2() / v4 / UDP(sport=100, dport=200) / Raw(b"abc"), "v4udp"),
        clean("pad_v4_tcp", l2() / v4 / tcp(1, 2, "R"), "v4tcp"),
        clean("pad_v4_tcp_1", l2() / v4 / tcp(1, 2, "PA") / Raw(b"!"), "v4tcp"),
        clean("pad_v4_icmp", l2() / v4 / ICMP(type=8, id=3), "v4icmp"),
        clean("pad_v6_udp_1", l2() / IPv6(src=V6_LOW, dst=V6_HIGH) / UDP(sport=3, dport=4) / Raw(b"?"), "v6udp"),
        clean("pad_vlan_v4_udp", l2(((0x8100, 9),)) / v4 / UDP(sport=5, dport=6), "v4udp", 1),
    ]


def short_ext():
    data = bytearray(bytes(l2() / IPv6() / hop_by_hop(16) / tcp())[:60])
    data[18:20] = struct.pack(">H", 6)
    return bytes(data)


# Frames shorter than the default minimum
def short_cases():
    return [
        bad("short_l2_10", bytes(range(10)), "L2_TRUNC"),
        bad("short_l2_13", bytes(l2())[:13], "L2_TRUNC"),
        bad("short_in_tag", bytes(l2(((0x8100, 1),)) / IP())[:16], "L2_TRUNC"),
        bad("short_in_second_tag", bytes(l2(((0x88A8, 1), (0x8100, 2))) / IP())[:20], "L2_TRUNC"),
        bad("short_v4_19", bytes(l2() / IP() / tcp())[:33], "IPV4_TRUNC"),
        bad("short_v4_0", bytes(l2() / IP())[:14], "IPV4_TRUNC"),
        bad("short_v6_39", bytes(l2() / IPv6() / tcp())[:53], "IPV6_TRUNC"),
        bad("short_v6_ext", short_ext(), "IPV6_EXT_TRUNC"),
        bad("short_v4_icmp", bytes(l2() / IP(src=V4_LOW, dst=V4_HIGH, proto=1, len=26) / Raw(b"\x08\0\0\0\0\0")), "ICMP_TRUNC"),
        clean("short_v4_tcp", l2() / IP(src=V4_LOW, dst=V4_HIGH) / tcp(), "v4tcp", size=0),
        clean("short_arp", l2() / ARP(), "arp", size=0),
    ]


# Headers that reach past the first 128 bytes
def beyond_cases():
    v6 = lambda: l2() / IPv6(src=V6_LOW, dst=V6_HIGH)
    return [
        bad("beyond_second_ext", frame_of(v6() / hop_by_hop(40) / dest_opts(40) / tcp(), 200), "BEYOND_WINDOW", key=0),
        bad("beyond_tcp_fixed", frame_of(v6() / hop_by_hop(56) / tcp() / Raw(b"w" * 40)), "BEYOND_WINDOW"),
        bad("beyond_udp", frame_of(l2(((0x8100, 1), (0x8100, 2))) / IPv6(src=V6_LOW, dst=V6_HIGH) / hop_by_hop(64) / UDP() / Raw(b"w" * 20)), "BEYOND_WINDOW"),
        bad("beyond_icmp6", frame_of(v6() / hop_by_hop(40) / dest_opts(32) / ICMPv6EchoRequest(id=2) / Raw(b"w" * 20)), "BEYOND_WINDOW"),
        clean("inside_tcp_ends_126", l2(((0x8100, 3),)) / IPv6(src=V6_LOW, dst=V6_HIGH) / hop_by_hop(16) / dest_opts(32) / tcp() / Raw(b"w" * 50), "v6tcp", 1),
        bad("beyond_tcp_ends_134", frame_of(l2(((0x8100, 3),)) / IPv6(src=V6_LOW, dst=V6_HIGH) / hop_by_hop(24) / dest_opts(32) / tcp() / Raw(b"w" * 50)), "BEYOND_WINDOW"),
        clean("inside_big_payload", v6() / hop_by_hop(8) / tcp() / Raw(b"w" * 1400), "v6tcp"),
    ]


# Bytes after the L3 end, inside and past the first 128 bytes
def trailer_cases():
    v4 = IP(src=V4_LOW, dst=V4_HIGH)
    v6 = IPv6(src=V6_LOW, dst=V6_HIGH)
    udp7 = UDP(sport=3000, dport=53) / Raw(b"seven!!")
    cases = [
        clean("trailer_v4_tcp_l3_54", l2() / v4 / tcp(), "v4tcp", size=0, trailer=246),
        bad("trailer_v4_tcp_l3_54_bad_sum", frame_of(l2() / v4 / tcp(chksum=0x0BAD), 0) + trailer_bytes(246), "L4_CSUM"),
        clean("trailer_v4_udp_odd_l3_end", l2() / v4 / udp7, "v4udp", size=0, trailer=208),
        bad("trailer_v4_udp_odd_bad_sum", frame_of(l2() / v4 / UDP(sport=3000, dport=53, chksum=0x0BAD) / Raw(b"seven!!"), 0) + trailer_bytes(208), "L4_CSUM"),
        clean("trailer_v6_udp", l2() / v6 / UDP(sport=546, dport=547) / Raw(b"u" * 8), "v6udp", size=0, trailer=186),
        bad("trailer_v6_udp_bad_sum", frame_of(l2() / v6 / UDP(sport=546, dport=547, chksum=0x0BAD) / Raw(b"u" * 8), 0) + trailer_bytes(186), "L4_CSUM"),
        clean("trailer_v6_ext_tcp", l2() / v6 / hop_by_hop(8) / tcp(5555, 443, "PA") / Raw(b"p" * 33), "v6tcp", size=0, trailer=450),
        clean("trailer_vlan2_v4_tcp", l2(((0x88A8, 7), (0x8100, 8))) / v4 / tcp() / Raw(b"v" * 10), "v4tcp", 2, size=0, trailer=900),
        clean("trailer_v6_icmp_echo", l2() / v6 / ICMPv6EchoRequest(id=0x2222, seq=1), "v6icmp", size=0, trailer=130),
        bad("trailer_v6_icmp_bad_sum", frame_of(l2() / v6 / ICMPv6EchoRequest(id=0x2222, seq=1, cksum=0x0BAD), 0) + trailer_bytes(130), "L4_CSUM"),
        clean("trailer_v4_icmp", l2() / v4 / ICMP(type=8, id=9, seq=2), "v4icmp", size=0, trailer=150),
        clean("trailer_l3_end_128", l2() / v4 / tcp() / Raw(b"e" * 74), "v4tcp", size=0, trailer=72),
        clean("trailer_l3_end_130", l2() / v4 / tcp() / Raw(b"e" * 76), "v4tcp", size=0, trailer=70),
        clean("trailer_one_byte", l2() / v4 / tcp() / Raw(b"e" * 80), "v4tcp", size=0, trailer=1),
    ]
    return cases


# Check order within a header and the window rules
def window_cases():
    v6 = lambda **kw: IPv6(src=V6_LOW, dst=V6_HIGH, **kw)
    options = [IPOption_NOP()] * 39 + [IPOption_EOL()]
    tcp_options = [("NOP", None)] * 40
    cases = [
        clean("tcp_options_cross_128_v4", l2(((0x88A8, 1), (0x8100, 2))) / IP(src=V4_LOW, dst=V4_HIGH, options=options) / tcp(options=tcp_options) / Raw(b"o" * 20), "v4tcp", 2, size=0),
        clean("tcp_options_cross_128_v6", l2(((0x8100, 3),)) / v6() / hop_by_hop(16) / dest_opts(32) / tcp(options=tcp_options) / Raw(b"o" * 9), "v6tcp", 1, size=0),
        clean("tcp_options_start_126", l2(((0x8100, 3),)) / v6() / hop_by_hop(16) / dest_opts(32) / tcp(options=[("MSS", 1460)]) / Raw(b"o" * 30), "v6tcp", 1, size=0),
        bad("tcp_trunc_before_window", frame_of(l2() / v6(nh=0) / hop_by_hop(64, nh=6) / Raw(b"t" * 12), 0) + trailer_bytes(30), "TCP_TRUNC"),
        bad("tcp_window_before_offset", frame_of(l2() / v6() / hop_by_hop(64) / tcp(dataofs=4) / Raw(b"t" * 10), 0), "BEYOND_WINDOW"),
        bad("udp_window_before_length", frame_of(l2(((0x8100, 1), (0x8100, 2))) / v6() / hop_by_hop(64) / UDP(len=3) / Raw(b"u" * 8), 0), "BEYOND_WINDOW"),
        bad("udp_trunc_before_window", frame_of(l2(((0x8100, 1), (0x8100, 2))) / v6(nh=0) / hop_by_hop(64, nh=17) / Raw(b"u" * 6), 0) + trailer_bytes(20), "UDP_TRUNC"),
        bad("icmp6_trunc_before_window", frame_of(l2(((0x8100, 1), (0x8100, 2))) / v6(nh=0) / hop_by_hop(64, nh=58) / Raw(b"\x80\0\0\0"), 0), "ICMP_TRUNC"),
        bad("ext_trunc_before_window", bytes(l2() / v6(plen=76) / hop_by_hop(40) / dest_opts(48) / tcp())[:130], "IPV6_EXT_TRUNC"),
    ]
    return cases


# IPv6 fragments and the Routing header pseudo-header
def v6frag_cases():
    v6 = lambda: l2() / IPv6(src=V6_LOW, dst=V6_HIGH)
    route = IPv6ExtHdrRouting(addresses=[V6_ROUTE], segleft=1)
    routed = bytes(v6() / route / tcp(7000, 8000, "S") / Raw(b"r" * 6))
    routed_udp = bytes(v6() / route / UDP(sport=7001, dport=8001) / Raw(b"r" * 5))
    cases = [
        clean("v6_atomic_fragment_tcp", v6() / IPv6ExtHdrFragment(offset=0, m=0, id=1) / tcp(4000, 80), "v6tcp"),
        bad("v6_atomic_fragment_bad_sum", frame_of(v6() / IPv6ExtHdrFragment(offset=0, m=0, id=1) / tcp(4000, 80, chksum=0x0BAD)), "L4_CSUM"),
        clean("v6_first_fragment_bad_sum", v6() / IPv6ExtHdrFragment(offset=0, m=1, id=2) / tcp(4001, 80, chksum=0x0BAD) / Raw(b"f" * 16), "v6tcp"),
        clean("v6_last_fragment", v6() / IPv6ExtHdrFragment(offset=20, m=0, id=2, nh=6) / Raw(b"f" * 24), "v6other", key=0),
        clean("v6_hbh_middle_fragment", v6() / hop_by_hop(8) / IPv6ExtHdrFragment(offset=3, m=1, id=3, nh=17) / Raw(b"f" * 16), "v6other", key=0),
        Case("v6_routing_header_dst_sum", pad(set_v6_l4_checksum(routed, 78, 6, V6_HIGH, 16)), 0, CLASS["v6tcp"], expect_fields(Ether(routed), 0, CLASS["v6tcp"])),
        bad("v6_routing_final_dst_sum", pad(set_v6_l4_checksum(routed, 78, 6, V6_ROUTE, 16)), "L4_CSUM"),
        Case("v6_routing_udp_dst_sum", pad(set_v6_l4_checksum(routed_udp, 78, 17, V6_HIGH, 6)), 0, CLASS["v6udp"], expect_fields(Ether(routed_udp), 0, CLASS["v6udp"])),
    ]
    return cases


# Extension headers that fail after the IPv6 header passed
def ext_fail_cases():
    v6 = lambda **kw: IPv6(src=V6_LOW, dst=V6_HIGH, tc=0xB8, hlim=17, **kw)
    tags = ((0x88A8, 12), (0x8100, 13))
    three = l2() / v6() / hop_by_hop(8) / dest_opts(8) / IPv6ExtHdrRouting() / tcp()
    three_tagged = l2(tags) / IPv6(src=V6_HIGH, dst=V6_LOW, tc=0x04, hlim=200) / hop_by_hop(8) / dest_opts(8) / IPv6ExtHdrRouting() / tcp()
    three_frag = l2() / v6() / IPv6ExtHdrRouting() / dest_opts(8) / IPv6ExtHdrFragment(m=1) / UDP()
    cut = bytearray(pad(bytes(l2() / v6() / hop_by_hop(8) / tcp()), 100))
    cut[55] = 7
    cut_tagged = bytearray(pad(bytes(l2(tags) / v6() / hop_by_hop(8) / dest_opts(8) / tcp()), 110))
    cut_tagged[71] = 9
    return [
        bad("ext_three_tcp", frame_of(three), "IPV6_EXT_DEPTH"),
        bad("ext_three_tcp_vlan2", frame_of(three_tagged), "IPV6_EXT_DEPTH"),
        bad("ext_three_fragment_udp", frame_of(three_frag), "IPV6_EXT_DEPTH"),
        bad("ext_cut_by_frame", bytes(cut), "IPV6_EXT_TRUNC"),
        bad("ext_second_cut_vlan2", bytes(cut_tagged), "IPV6_EXT_TRUNC"),
        bad("ext_second_past_window", frame_of(l2() / v6() / hop_by_hop(40) / dest_opts(40) / tcp(), 200), "BEYOND_WINDOW", key=0),
        bad("ext_second_past_window_vlan2", frame_of(l2(tags) / v6() / hop_by_hop(64) / dest_opts(8) / tcp(), 200), "BEYOND_WINDOW", key=0),
    ]


# IPv4 followed by extension headers that fail, for a program that sends IPv4 on to EXT
def ext_after_ipv4_cases():
    v4 = lambda **kw: IP(src=V4_LOW, dst=V4_HIGH, ttl=33, tos=0x48, **kw)
    one_word = [IPOption_NOP()] * 3 + [IPOption_EOL()]
    ten_words = [IPOption_NOP()] * 39 + [IPOption_EOL()]
    tags = ((0x88A8, 21), (0x8100, 22))
    return [
        clean("ext4_hbh_cut_options_fragment", l2() / v4(proto=0, flags="MF", options=one_word) / Raw(b"\x06\x07" + b"h" * 6), "v4other"),
        clean("ext4_dest_past_window_vlan2", l2(tags) / v4(proto=60, options=ten_words) / Raw(b"\x06\x07" + b"d" * 100), "v4other", 2),
        clean("ext4_routing_one_byte_left", l2() / v4(proto=43) / Raw(b"\x06"), "v4other", size=0),
        clean("ext4_fragment_header_cut", l2() / v4(proto=44) / Raw(b"\x06\x00\x00\x01"), "v4other", size=0),
        clean("ext4_control_tcp", l2() / v4() / tcp(), "v4tcp"),
    ]


# ICMP over IPv4 with correct and bad checksums, and ICMPv6 beside it
def icmp_sum_cases():
    v4 = lambda **kw: IP(src=V4_LOW, dst=V4_HIGH, **kw)
    back = lambda **kw: IP(src=V4_HIGH, dst=V4_LOW, **kw)
    options = [IPOption_NOP()] * 7 + [IPOption_EOL()]
    v6 = IPv6(src=V6_LOW, dst=V6_HIGH)
    return [
        clean("icmp_echo_request", l2() / v4() / ICMP(type=8, id=0x4242, seq=1), "v4icmp"),
        clean("icmp_echo_reply", l2() / back() / ICMP(type=0, id=0x4242, seq=1), "v4icmp"),
        clean("icmp_echo_request_56", l2() / v4() / ICMP(type=8, id=0x0101, seq=7) / Raw(bytes(range(56))), "v4icmp", size=0),
        clean("icmp_echo_reply_odd", l2() / back() / ICMP(type=0, id=0xFFFE, seq=9) / Raw(b"odd-payload-13"[:13]), "v4icmp"),
        clean("icmp_echo_request_vlan", l2(((0x8100, 40),)) / v4() / ICMP(type=8, id=0x7B3C, seq=2) / Raw(b"v" * 18), "v4icmp", 1),
        clean("icmp_echo_reply_options_vlan2", l2(((0x88A8, 41), (0x8100, 42))) / back(options=options) / ICMP(type=0, id=0x0BAD, seq=3) / Raw(b"w" * 24), "v4icmp", 2),
        clean("icmp_unreachable", l2() / v4() / ICMP(type=3, code=3) / Raw(b"\0" * 28), "v4icmp"),
        clean("icmp_echo_request_trailer", l2() / v4() / ICMP(type=8, id=0x5151, seq=4) / Raw(b"t" * 40), "v4icmp", size=0, trailer=120),
        clean("icmp_echo_bad_sum", l2() / v4() / ICMP(type=8, id=7, chksum=0x1234), "v4icmp"),
        clean("icmp6_echo_request", l2() / v6 / ICMPv6EchoRequest(id=0x1111, seq=3), "v6icmp"),
        bad("icmp6_echo_bad_sum", frame_of(l2() / v6 / ICMPv6EchoRequest(id=1, cksum=0x0BAD)), "L4_CSUM"),
    ]


# IPv4 packets that the standard program ends at its other-protocol word
def eth_again_cases():
    v4 = lambda **kw: IP(src=V4_LOW, dst=V4_HIGH, **kw)
    options = [IPOption_NOP()] * 11 + [IPOption_EOL()]
    return [
        clean("eth_again_gre", l2() / v4(proto=47) / Raw(b"\0\0\x08\0" + b"g" * 20), "v4other"),
        clean("eth_again_gre_vlan", l2(((0x8100, 77),)) / v4(proto=47) / Raw(b"\0\0\x86\xdd" + b"{<" * 12), "v4other", 1),
        clean("eth_again_esp_options_vlan2", l2(((0x88A8, 5), (0x8100, 6))) / v4(proto=50, options=options) / Raw(b"\x81\x00" * 16), "v4other", 2),
        clean("eth_again_fragment_middle", l2() / v4(flags="MF", frag=5, id=9, proto=6) / Raw(b"\x88\xa8" * 12), "v4other", key=0),
        clean("eth_again_fragment_last", l2() / v4(frag=8, id=9, proto=17) / Raw(b"l" * 8), "v4other", key=0),
        clean("eth_again_tcp", l2() / v4() / tcp(), "v4tcp"),
        clean("eth_again_v6_no_next", l2() / IPv6(src=V6_LOW, dst=V6_HIGH, nh=59), "v6other"),
        clean("eth_again_arp", l2() / ARP(psrc=V4_LOW, pdst=V4_HIGH), "arp"),
    ]


def with_bad_l4_sum(packet, l4, offset):
    """Frame bytes with one byte of a correct L4 checksum changed."""
    data = bytearray(bytes(packet))
    data[l4 + offset] ^= 0x5A
    return bytes(data)


# IPv4 traffic for programs whose L4 words go on to an END word: 94-byte TCP frames of new
# flows that differ only in their ports, right and wrong checksums, and the other classes
def l4_end_v4_cases():
    v4 = lambda **kw: IP(src=V4_LOW, dst=V4_HIGH, **kw)
    back = lambda **kw: IP(src=V4_HIGH, dst=V4_LOW, **kw)
    payload = Raw(bytes((7 * i + 3) & 0xFF for i in range(40)))
    options = [IPOption_NOP()] * 7 + [IPOption_EOL()]
    tags = ((0x88A8, 31), (0x8100, 32))
    cases = []
    for sport in (40001, 40002, 40003, 40004):
        cases.append(clean(f"tcp_syn_{sport}", l2() / v4() / tcp(sport, 80, "S", sport * 7) / payload, "v4tcp", size=0))
        cases.append(clean(f"tcp_ack_{sport}", l2() / v4() / tcp(sport, 80, "A", sport * 11) / payload, "v4tcp", size=0))
    cases += [
        clean("tcp_syn_40001_8080", l2() / v4() / tcp(40001, 8080, "S", 5) / payload, "v4tcp", size=0),
        clean("tcp_ack_reverse_40001", l2() / back() / tcp(80, 40001, "A", 9) / payload, "v4tcp", size=0),
        bad("tcp_syn_bad_sum_40005", with_bad_l4_sum(l2() / v4() / tcp(40005, 80, "S", 1) / payload, 34, 16), "L4_CSUM"),
        bad("tcp_ack_bad_sum_40006", with_bad_l4_sum(l2() / v4() / tcp(40006, 80, "A", 2) / payload, 34, 17), "L4_CSUM"),
        bad("tcp_syn_bad_sum_40001", with_bad_l4_sum(l2() / v4() / tcp(40001, 80, "S", 3) / payload, 34, 17), "L4_CSUM"),
        clean("tcp_syn_vlan1", l2(((0x8100, 30),)) / v4() / tcp(40007, 80, "S") / payload, "v4tcp", 1, size=0),
        clean("tcp_ack_vlan2_options", l2(tags) / back(options=options) / tcp(443, 40008, "A") / payload, "v4tcp", 2, size=0),
        bad("tcp_ack_bad_sum_vlan2", with_bad_l4_sum(l2(tags) / v4() / tcp(40009, 443, "A") / payload, 22 + 20, 16), "L4_CSUM"),
        clean("tcp_first_fragment_bad_sum", l2() / v4(flags="MF", id=4) / tcp(40010, 80, "S", chksum=0x0BAD) / Raw(b"f" * 16), "v4tcp"),
        bad("tcp_offset_4", frame_of(l2() / v4() / tcp(40011, 80, "S", dataofs=4) / payload), "TCP_OFFSET"),
        bad("tcp_cut_by_ip_length", with_ipv4_checksum(frame_of(l2() / v4(len=30) / tcp(40012, 80)), 14), "TCP_TRUNC"),
        bad("tcp_bad_header_sum", frame_of(l2() / v4(chksum=3) / tcp(40013, 80) / payload), "IPV4_CSUM"),
        clean("udp_5353", l2() / v4() / UDP(sport=5353, dport=53) / Raw(b"q" * 24), "v4udp"),
        clean("udp_5354", l2() / v4() / UDP(sport=5354, dport=53) / Raw(b"q" * 24), "v4udp"),
        clean("udp_reverse_5353", l2() / back() / UDP(sport=53, dport=5353) / Raw(b"a" * 40), "v4udp", size=0),
        clean("udp_zero_sum", l2() / v4() / UDP(sport=7000, dport=7001, chksum=0) / Raw(b"z" * 12), "v4udp"),
        bad("udp_bad_sum", with_bad_l4_sum(l2() / v4() / UDP(sport=5355, dport=53) / Raw(b"q" * 24), 34, 6), "L4_CSUM"),
        bad("udp_length_3", frame_of(l2() / v4() / UDP(sport=5356, dport=53, len=3)), "UDP_LEN"),
        clean("icmp_echo_request_4242", l2() / v4() / ICMP(type=8, id=0x4242, seq=1) / Raw(b"p" * 32), "v4icmp", size=0),
        clean("icmp_echo_reply_4242", l2() / back() / ICMP(type=0, id=0x4242, seq=1) / Raw(b"p" * 32), "v4icmp", size=0),
        clean("icmp_echo_request_4243", l2() / v4() / ICMP(type=8, id=0x4243, seq=1) / Raw(b"p" * 32), "v4icmp", size=0),
        clean("icmp_echo_bad_sum", l2() / v4() / ICMP(type=8, id=0x4244, chksum=0x1234), "v4icmp"),
        clean("icmp_unreachable", l2() / v4() / ICMP(type=3, code=3) / Raw(b"\0" * 28), "v4icmp"),
        clean("gre", l2() / v4(proto=47) / Raw(b"\0\0\x08\0" + b"g" * 20), "v4other"),
        clean("fragment_middle", l2() / v4(flags="MF", frag=5, id=9, proto=6) / Raw(b"m" * 24), "v4other", key=0),
        clean("arp", l2() / ARP(psrc=V4_LOW, pdst=V4_HIGH), "arp"),
        clean("v6_tcp", l2() / IPv6(src=V6_LOW, dst=V6_HIGH) / tcp(1234, 443, "S"), "v6tcp"),
    ]
    return cases


# The same for IPv6, with extension headers in front of the L4 header
def l4_end_v6_cases():
    v6 = lambda: IPv6(src=V6_LOW, dst=V6_HIGH, tc=0x28, hlim=60)
    back = lambda: IPv6(src=V6_HIGH, dst=V6_LOW)
    payload = Raw(bytes((5 * i + 1) & 0xFF for i in range(40)))
    tags = ((0x88A8, 41), (0x8100, 42))
    cases = []
    for sport in (1234, 1235, 1236):
        cases.append(clean(f"tcp_syn_{sport}", l2() / v6() / tcp(sport, 443, "S", sport * 3) / payload, "v6tcp", size=0))
        cases.append(clean(f"tcp_ack_{sport}", l2() / v6() / tcp(sport, 443, "A", sport * 5) / payload, "v6tcp", size=0))
    cases += [
        clean("tcp_ack_reverse_1234", l2() / back() / tcp(443, 1234, "A") / payload, "v6tcp", size=0),
        bad("tcp_syn_bad_sum", with_bad_l4_sum(l2() / v6() / tcp(1237, 443, "S") / payload, 54, 16), "L4_CSUM"),
        bad("tcp_ack_bad_sum", with_bad_l4_sum(l2() / v6() / tcp(1238, 443, "A") / payload, 54, 17), "L4_CSUM"),
        clean("tcp_syn_hbh_dest", l2() / v6() / hop_by_hop(8) / dest_opts(16) / tcp(1239, 443, "S") / payload, "v6tcp", size=0),
        clean("tcp_ack_vlan2_hbh_dest", l2(tags) / v6() / hop_by_hop(8) / dest_opts(8) / tcp(1240, 443, "A"), "v6tcp", 2),
        bad("tcp_bad_sum_hbh", with_bad_l4_sum(l2() / v6() / hop_by_hop(8) / tcp(1241, 443, "S") / payload, 62, 16), "L4_CSUM"),
        clean("tcp_first_fragment_bad_sum", l2() / v6() / IPv6ExtHdrFragment(offset=0, m=1, id=6) / tcp(1242, 443, chksum=0x0BAD) / Raw(b"f" * 16), "v6tcp"),
        clean("fragment_later", l2() / v6() / IPv6ExtHdrFragment(offset=20, m=0, id=6, nh=6) / Raw(b"f" * 24), "v6other", key=0),
        bad("tcp_offset_4", frame_of(l2() / v6() / tcp(1243, 443, "S", dataofs=4) / payload), "TCP_OFFSET"),
        clean("udp_546", l2() / v6() / UDP(sport=546, dport=547) / Raw(b"u" * 24), "v6udp"),
        clean("udp_548", l2() / v6() / UDP(sport=548, dport=547) / Raw(b"u" * 24), "v6udp"),
        clean("udp_routing", l2() / v6() / IPv6ExtHdrRouting() / UDP(sport=549, dport=547) / Raw(b"r" * 8), "v6udp"),
        bad("udp_bad_sum", with_bad_l4_sum(l2() / v6() / UDP(sport=550, dport=547) / Raw(b"u" * 24), 54, 7), "L4_CSUM"),
        clean("icmp6_echo_request_1111", l2() / v6() / ICMPv6EchoRequest(id=0x1111, seq=3) / Raw(b"e" * 16), "v6icmp"),
        clean("icmp6_echo_reply_1111", l2() / back() / ICMPv6EchoReply(id=0x1111, seq=3) / Raw(b"e" * 16), "v6icmp"),
        clean("icmp6_echo_request_2222", l2() / v6() / hop_by_hop(8) / ICMPv6EchoRequest(id=0x2222, seq=4), "v6icmp"),
        bad("icmp6_echo_bad_sum", with_bad_l4_sum(l2() / v6() / ICMPv6EchoRequest(id=0x3333, seq=5), 54, 2), "L4_CSUM"),
        clean("icmp6_neighbor_solicit", l2() / v6() / ICMPv6ND_NS(tgt=V6_HIGH), "v6icmp"),
        clean("no_next_header", l2() / IPv6(src=V6_LOW, dst=V6_HIGH, nh=59), "v6other"),
        clean("v4_tcp", l2() / IP(src=V4_LOW, dst=V4_HIGH) / tcp(40001, 80, "S"), "v4tcp"),
    ]
    return cases


# Flow order pairs: a deep header then a short frame of one flow
def order_cases():
    cases = []
    for index in range(4):
        deep = l2() / IPv6(src=V6_LOW, dst=V6_HIGH) / hop_by_hop(16) / dest_opts(16) / tcp(2000 + index, 80) / Raw(b"d" * 8)
        short = l2() / IPv6(src=V6_LOW, dst=V6_HIGH) / tcp(2000 + index, 80, "A")
        cases.append(clean(f"order_deep_{index}", deep, "v6tcp"))
        cases.append(clean(f"order_short_{index}", short, "v6tcp"))
    return cases


# Rate streams
def rate_cases():
    cases = []
    for index in range(64):
        packet = l2() / IP(src=V4_LOW, dst=V4_HIGH) / tcp(10000 + index, 443, "A", index)
        cases.append(clean(f"rate_tcp64_{index}", packet, "v4tcp", size=64))
    return cases


def deep_rate_cases():
    cases = []
    for index in range(64):
        tags = ((0x88A8, 10), (0x8100, 20))
        packet = l2(tags) / IPv6(src=V6_LOW, dst=V6_HIGH) / hop_by_hop(8) / dest_opts(8) / tcp(20000 + index, 22, "A")
        cases.append(clean(f"rate_deep_{index}", packet, "v6tcp", 2, size=0))
    return cases


def mixed_cases(groups, count, seed):
    generator = random.Random(seed)
    pool = [case for group in groups for case in group]
    return [generator.choice(pool) for _ in range(count)]


def write_pcap(path, cases, start_ns):
    with open(path, "wb") as handle:
        handle.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))
        for index, case in enumerate(cases):
            stamp = start_ns + 1000 * index
            handle.write(struct.pack("<IIII", stamp // 10**9, stamp % 10**9, len(case.frame), len(case.frame)))
            handle.write(case.frame)


def write_manifest(path, cases):
    keys = ("vlans", "l3", "l4", "proto", "sport", "dport")
    with open(path, "w") as handle:
        handle.write(f"# Generated by {GENERATOR}. Do not edit.\n")
        handle.write("# name length code class " + " ".join(keys) + " key sum_end\n")
        for case in cases:
            values = [str(case.expect.get(key, "-")) for key in keys]
            handle.write(f"{case.name} {len(case.frame)} {case.code} {case.klass} {' '.join(values)} {case.key} {case.sum_end}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)

    groups = {
        "clean": clean_cases(),
        "vlan": vlan_cases(),
        "ipv6ext": ipv6_ext_cases(),
        "ipv4": ipv4_cases(),
        "malformed": malformed_cases(),
        "checksum": checksum_cases(),
        "padding": padding_cases(),
        "short": short_cases(),
        "beyond": beyond_cases(),
        "trailer": trailer_cases(),
        "window": window_cases(),
        "v6frag": v6frag_cases(),
        "extfail": ext_fail_cases(),
        "ext4fail": ext_after_ipv4_cases(),
        "icmpsum": icmp_sum_cases(),
        "ethagain": eth_again_cases(),
        "l4end_v4": l4_end_v4_cases(),
        "l4end_v6": l4_end_v6_cases(),
        "order": order_cases(),
        "rate_tcp64": rate_cases(),
        "rate_deep": deep_rate_cases(),
    }
    regular = [groups[name] for name in ("clean", "vlan", "ipv6ext", "ipv4", "malformed", "checksum", "padding", "beyond",
                                        "trailer", "window", "v6frag")]
    groups["mix"] = mixed_cases(regular, 600, 20261)

    # Write each group as a pcap and its manifest
    for stream, (name, cases) in enumerate(sorted(groups.items())):
        base = os.path.join(args.outdir, f"fe_{name}")
        write_pcap(base + ".pcap", cases, 1_000_000_000 * (stream + 1))
        write_manifest(base + ".txt", cases)
        print(f"gen_fe_pcaps: {name}: {len(cases)} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
