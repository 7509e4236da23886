#!/usr/bin/env python3
"""Traffic of the auto-insert and ready-list cases of the system test.

Each auto-insert pcap has a step file with one line per frame: its name, then the lookup
status that the specification gives it with CTRL.AUTO_INSERT set and with it clear. A status
of "-" means the frame never reaches a lookup. Probe frames come first and witness frames,
plain segments of the same flows, after them, so that a witness shows whether its probe left
an entry.
"""

import argparse
import os
import sys

from scapy.layers.inet import GRE, ICMP, IP, TCP, UDP
from scapy.layers.inet6 import (ICMPv6PacketTooBig, IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
                                IPv6ExtHdrHopByHop, IPv6ExtHdrRouting)
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_sys_traffic import HOST, ROUTER, frame_bytes, write_pcap  # noqa: E402

LOCAL_ETHER_TYPE = 0x88B5

# Bytes 12 and 13 of a TCP header with data offset 5 and SYN alone
SYN_LOOKALIKE = bytes([0x04, 0x00, 0x00, 0x50, 0x00, 0x00, 0x00, 0x01, 0x00, 0x00, 0x00, 0x00,
                       0x50, 0x02, 0x20, 0x00, 0x00, 0x00, 0x00, 0x00])


def ether():
    return Ether(src=HOST, dst=ROUTER)


def v4(index):
    return IP(src=f"10.70.{index >> 8}.{index & 0xFF}", dst="10.71.0.1", ttl=64)


def v6(index):
    return IPv6(src=f"fd00:70::{index:x}", dst="fd00:71::1", hlim=64)


def tcp(index, flags, **fields):
    return TCP(sport=2000 + index, dport=443, flags=flags, seq=90000 + index, **fields)


class Steps:
    """Frames of one pcap with the statuses the specification gives them."""

    def __init__(self):
        self.frames = []
        self.lines = []

    def add(self, name, packet, on, off=None):
        data = packet if isinstance(packet, bytes) else frame_bytes(packet)
        self.frames.append(data)
        self.lines.append(f"{name} {on} {off or on}")

    def write(self, out, base):
        write_pcap(os.path.join(out, base + ".pcap"), self.frames)
        with open(os.path.join(out, base + ".steps"), "w") as steps:
            steps.write("\n".join(self.lines) + "\n")


def corrupt_l4_checksum(packet):
    """The frame with its TCP or UDP checksum off by one."""
    data = bytearray(frame_bytes(packet))
    layer = packet.getlayer(TCP) or packet.getlayer(UDP)
    offset = len(bytes(packet)) - len(bytes(layer)) + (16 if isinstance(layer, TCP) else 6)
    data[offset + 1] ^= 0x01
    return bytes(data)


def autoinsert():
    """TCP flag combinations, encapsulations and frames whose bytes at the TCP flag offset read
    as a SYN. Flows 0 to 63 are probes with a witness each; flows from 64 on have none."""
    steps = Steps()
    witnesses = []

    def probe(name, packet, on, off=None, witness=None, witness_on=None, witness_off=None):
        steps.add(name, packet, on, off)
        if witness is not None:
            witnesses.append((name + "_witness", witness, witness_on, witness_off))

    def tcp_probe(name, index, flags, on, **fields):
        # The recovery firmware inserts every NOT_FOUND TCP or UDP flow at retire, so each
        # witness of a well-formed probe finds an entry
        probe(name, ether() / v4(index) / tcp(index, flags, **fields), on, "NOT_FOUND" if on == "NEW" else on,
              ether() / v4(index) / tcp(index, "A"), "HIT", "HIT")

    # Flags on IPv4
    tcp_probe("syn", 0, "S", "NEW")
    tcp_probe("syn_ack", 1, "SA", "NOT_FOUND")
    tcp_probe("ack", 2, "A", "NOT_FOUND")
    tcp_probe("syn_rst", 3, "SR", "NEW")
    tcp_probe("syn_fin", 4, "SF", "NEW")
    tcp_probe("syn_rst_ack", 5, "SRA", "NOT_FOUND")
    tcp_probe("syn_ece_cwr", 6, "SEC", "NEW")
    tcp_probe("syn_psh_urg", 7, "SPU", "NEW")
    tcp_probe("all_flags", 8, 0xFF, "NOT_FOUND")
    tcp_probe("all_but_ack", 9, 0xEF, "NEW")
    tcp_probe("no_flags", 10, 0x00, "NOT_FOUND")
    tcp_probe("fin", 11, "F", "NOT_FOUND")
    tcp_probe("rst", 12, "R", "NOT_FOUND")
    tcp_probe("syn_options", 13, "S",
              "NEW", options=[("MSS", 1460), ("WScale", 7), ("SAckOK", b""), ("Timestamp", (1, 0))])
    probe("syn_payload", ether() / v4(14) / tcp(14, "S") / Raw(bytes(range(40))), "NEW", "NOT_FOUND",
          ether() / v4(14) / tcp(14, "A"), "HIT", "HIT")

    # Encapsulations that move the TCP header
    probe("vlan_syn", ether() / Dot1Q(vlan=100) / v4(15) / tcp(15, "S"), "NEW", "NOT_FOUND",
          ether() / v4(15) / tcp(15, "A"), "HIT", "HIT")
    probe("qinq_syn", ether() / Dot1AD(vlan=7) / Dot1Q(vlan=200) / v4(16) / tcp(16, "S"), "NEW", "NOT_FOUND",
          ether() / Dot1Q(vlan=200) / v4(16) / tcp(16, "A"), "HIT", "HIT")
    probe("qinq_syn_ack", ether() / Dot1AD(vlan=7) / Dot1Q(vlan=200) / v4(17) / tcp(17, "SA"), "NOT_FOUND",
          None, ether() / v4(17) / tcp(17, "A"), "HIT", "HIT")
    options = IP(src=v4(18).src, dst=v4(18).dst, ttl=64, options=[b"\x01\x01\x01\x00", b"\x01\x01\x01\x00"])
    probe("ipv4_options_syn", ether() / options / tcp(18, "S"), "NEW", "NOT_FOUND",
          ether() / v4(18) / tcp(18, "A"), "HIT", "HIT")
    first_fragment = IP(src=v4(19).src, dst=v4(19).dst, ttl=64, flags="MF", frag=0)
    probe("ipv4_first_fragment_syn", ether() / first_fragment / tcp(19, "S") / Raw(bytes(16)), "NEW", "NOT_FOUND",
          ether() / v4(19) / tcp(19, "A"), "HIT", "HIT")
    probe("ipv6_syn", ether() / v6(20) / tcp(20, "S"), "NEW", "NOT_FOUND", ether() / v6(20) / tcp(20, "A"), "HIT", "HIT")
    probe("ipv6_syn_ack", ether() / v6(21) / tcp(21, "SA"), "NOT_FOUND", None,
          ether() / v6(21) / tcp(21, "A"), "HIT", "HIT")
    probe("ipv6_two_ext_syn", ether() / v6(22) / IPv6ExtHdrHopByHop() / IPv6ExtHdrDestOpt() / tcp(22, "S"),
          "NEW", "NOT_FOUND", ether() / v6(22) / tcp(22, "A"), "HIT", "HIT")
    probe("ipv6_routing_syn", ether() / v6(23) / IPv6ExtHdrRouting(addresses=[], segleft=0) / tcp(23, "S"),
          "NEW", "NOT_FOUND", ether() / v6(23) / tcp(23, "A"), "HIT", "HIT")
    probe("qinq_ipv6_two_ext_syn", ether() / Dot1AD(vlan=9) / Dot1Q(vlan=10) / v6(24) / IPv6ExtHdrHopByHop() / IPv6ExtHdrDestOpt() / tcp(24, "S"),
          "NEW", "NOT_FOUND", ether() / v6(24) / tcp(24, "A"), "HIT", "HIT")
    probe("ipv6_first_fragment_syn", ether() / v6(25) / IPv6ExtHdrFragment(offset=0, m=1, id=25) / tcp(25, "S"),
          "NEW", "NOT_FOUND", ether() / v6(25) / tcp(25, "A"), "HIT", "HIT")

    # Other protocols whose byte 13 after the L3 header reads 0x02
    probe("udp_lookalike", ether() / v4(26) / UDP(sport=2026, dport=443) / Raw(SYN_LOOKALIKE[8:]), "NOT_FOUND",
          None, ether() / v4(26) / UDP(sport=2026, dport=443) / Raw(bytes(20)), "HIT", "HIT")
    probe("ipv6_udp_lookalike", ether() / v6(27) / UDP(sport=2027, dport=443) / Raw(SYN_LOOKALIKE[8:]),
          "NOT_FOUND", None, ether() / v6(27) / UDP(sport=2027, dport=443) / Raw(bytes(20)), "HIT", "HIT")
    probe("ipv6_ext_udp_lookalike", ether() / v6(28) / IPv6ExtHdrHopByHop() / UDP(sport=2028, dport=443) / Raw(SYN_LOOKALIKE[8:]), "NOT_FOUND",
          None, ether() / v6(28) / UDP(sport=2028, dport=443) / Raw(bytes(20)), "HIT", "HIT")

    # Flows without a witness: ICMP types and protocols that the recovery firmware passes
    probe("icmp_type_2", ether() / v4(64) / ICMP(type=2, code=0) / Raw(SYN_LOOKALIKE[8:]), "NOT_FOUND")
    probe("icmp_echo_lookalike", ether() / v4(65) / ICMP(type=8, id=0x0202, seq=2) / Raw(SYN_LOOKALIKE[8:]),
          "NOT_FOUND")
    probe("icmpv6_too_big", ether() / v6(66) / ICMPv6PacketTooBig(mtu=0x0202) / Raw(bytes(48)), "NOT_FOUND")
    no_next = ether() / v6(67) / IPv6ExtHdrHopByHop(nh=59) / Raw(bytes(tcp(67, "S")))
    probe("ipv6_ext_no_next_header", no_next, "NOT_FOUND")
    probe("ipv4_protocol_253", ether() / IP(src=v4(68).src, dst=v4(68).dst, ttl=64, proto=253) / Raw(bytes(tcp(68, "S"))),
          "NOT_FOUND")
    probe("gre_inner_syn", ether() / v4(69) / GRE(proto=0x0800) / v4(169) / tcp(169, "S"), "NOT_FOUND")

    # Fragments after the first have no flow key whatever their bytes
    later = IP(src=v4(70).src, dst=v4(70).dst, ttl=64, proto=6, flags=0, frag=185)
    probe("ipv4_later_fragment", ether() / later / Raw(SYN_LOOKALIKE), "NO_FLOW")
    probe("ipv6_later_fragment", ether() / v6(71) / IPv6ExtHdrFragment(offset=185, m=0, nh=6, id=71) / Raw(SYN_LOOKALIKE),
          "NO_FLOW")

    for name, packet, on, off in witnesses:
        steps.add(name, packet, on, off)
    return steps


def malformed(actions):
    """SYNs with a malformed TCP header, a bad checksum or a header the parser cannot read.
    With every action 0 a packet with a flow key is looked up, but only a TCP header that passed
    its checks records its flags (the checksum codes do not count). With actions set, code 19
    is dispatched without a flow, code 14 is punted and code 15 dropped."""
    steps = Steps()
    witnesses = []
    checksum = "NO_FLOW" if actions else "NEW"
    checksum_off = "NO_FLOW" if actions else "NOT_FOUND"

    # L3 length ends 12 bytes into the TCP header, the frame holds all of it
    short = ether() / IP(src=v4(80).src, dst=v4(80).dst, ttl=64, len=32) / tcp(80, "S")
    steps.add("tcp_truncated_syn", bytes(short) + bytes(max(0, 60 - len(bytes(short)))), "-" if actions else "NOT_FOUND")
    steps.add("tcp_data_offset_4_syn", ether() / v4(81) / tcp(81, "S", dataofs=4), "-" if actions else "NOT_FOUND")
    steps.add("tcp_bad_checksum_syn", corrupt_l4_checksum(ether() / v4(82) / tcp(82, "S")), checksum, checksum_off)
    witnesses.append(("tcp_bad_checksum_syn_witness", ether() / v4(82) / tcp(82, "A"),
                      "NOT_FOUND" if actions else "HIT", "NOT_FOUND"))
    steps.add("ipv6_bad_checksum_syn", corrupt_l4_checksum(ether() / v6(83) / tcp(83, "S")), checksum, checksum_off)
    witnesses.append(("ipv6_bad_checksum_syn_witness", ether() / v6(83) / tcp(83, "A"),
                      "NOT_FOUND" if actions else "HIT", "NOT_FOUND"))

    # Two tags, IPv6 and a 64-byte Hop-by-Hop header put the TCP header at byte 126
    hop_by_hop = bytes([6, 7, 0x01, 60]) + bytes(60)
    beyond = ether() / Dot1AD(vlan=3) / Dot1Q(vlan=4) / IPv6(src=v6(84).src, dst=v6(84).dst, hlim=64, nh=0) / \
        Raw(hop_by_hop + bytes(tcp(84, "S")))
    steps.add("tcp_beyond_window_syn", beyond, "NOT_FOUND")

    # Headers in front of TCP that take the flow key away
    bad_ip = bytearray(frame_bytes(ether() / v4(85) / tcp(85, "S")))
    bad_ip[24] ^= 0x01
    steps.add("ipv4_bad_header_checksum_syn", bytes(bad_ip), "NO_FLOW")
    three = ether() / v6(86) / IPv6ExtHdrHopByHop() / IPv6ExtHdrDestOpt() / IPv6ExtHdrDestOpt() / tcp(86, "S")
    steps.add("ipv6_three_ext_syn", three, "NO_FLOW")

    for name, packet, on, off in witnesses:
        steps.add(name, packet, on, off)
    return steps


def toggle():
    """Three rounds of SYNs of new flows: auto-insert on, off and on again, each round followed
    by a witness of every flow. The step file gives the statuses for that sequence of settings."""
    steps = Steps()
    for round_index, state in enumerate(["NEW", "NOT_FOUND", "NEW"]):
        for flow in range(8):
            index = 100 + 8 * round_index + flow
            steps.add(f"round{round_index}_syn", ether() / v4(index) / tcp(index, "S"), state)
        for flow in range(8):
            index = 100 + 8 * round_index + flow
            steps.add(f"round{round_index}_witness", ether() / v4(index) / tcp(index, "A"), "HIT")
    return steps


def firewall():
    """IPv4 TCP flags and an IPv6 SYN between inside hosts for the firewall, which opens a
    connection only on a SYN without ACK, RST and FIN, drops any other packet without a
    connection (with delete when it was auto-inserted) and punts IPv6 TCP. The witnesses show
    which probes left an entry."""
    steps = Steps()
    witnesses = []

    def inside(index):
        return IP(src=f"10.0.{index >> 8}.{index & 0xFF}", dst="10.0.200.1", ttl=64)

    def probe(name, index, flags, on, opens, vlan=False):
        packet = ether() / inside(index) / tcp(index, flags)
        if vlan:
            packet = ether() / Dot1Q(vlan=300) / inside(index) / tcp(index, flags)
        steps.add(name, packet, on, "NOT_FOUND" if on == "NEW" else on)
        witnesses.append((name + "_witness", ether() / inside(index) / tcp(index, "A"),
                          "HIT" if opens else "NOT_FOUND", "HIT" if opens else "NOT_FOUND"))

    probe("syn", 120, "S", "NEW", True)
    probe("syn_ack", 121, "SA", "NOT_FOUND", False)
    probe("ack", 122, "A", "NOT_FOUND", False)
    probe("syn_rst", 123, "SR", "NEW", False)
    probe("syn_fin", 124, "SF", "NEW", False)
    probe("syn_rst_ack", 125, "SRA", "NOT_FOUND", False)
    probe("syn_ece_cwr", 126, "SEC", "NEW", True)
    probe("all_but_ack", 127, 0xEF, "NEW", False)
    probe("vlan_syn", 128, "S", "NEW", True, vlan=True)
    steps.add("ipv6_syn", ether() / v6(129) / tcp(129, "S"), "NEW", "NOT_FOUND")
    witnesses.append(("ipv6_syn_witness", ether() / v6(129) / tcp(129, "A"), "HIT", "NOT_FOUND"))
    for name, packet, on, off in witnesses:
        steps.add(name, packet, on, off)
    return steps


def no_flow():
    """Frames that the dispatcher takes without a lookup: ARP, a local EtherType and IPv4
    fragments after the first, of several lengths."""
    frames = []
    for index in range(64):
        kind = index % 4
        if kind == 0:
            packet = ether() / ARP(op=1, psrc=f"10.72.0.{index + 1}", pdst="10.72.0.254")
        elif kind == 1:
            packet = Ether(src=HOST, dst=ROUTER, type=LOCAL_ETHER_TYPE) / Raw(bytes((index + i) & 0xFF for i in range(46 + 4 * index)))
        elif kind == 2:
            later = IP(src=f"10.73.0.{index + 1}", dst="10.74.0.1", ttl=64, proto=6, flags=0, frag=64 + index)
            packet = ether() / later / Raw(SYN_LOOKALIKE + bytes(8 * index))
        else:
            later = IP(src=f"10.73.1.{index + 1}", dst="10.74.0.1", ttl=64, proto=17, flags="MF", frag=8 + index)
            packet = ether() / later / Raw(bytes(40 + index))
        frames.append(frame_bytes(packet))
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output directory")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print("auto-insert and ready-list traffic:")
    autoinsert().write(args.out, "dispatch_autoinsert")
    malformed(False).write(args.out, "dispatch_malformed")
    malformed(True).write(args.out, "dispatch_malformed_actions")
    toggle().write(args.out, "dispatch_toggle")
    firewall().write(args.out, "dispatch_firewall")
    write_pcap(os.path.join(args.out, "dispatch_noflow.pcap"), no_flow())
    return 0


if __name__ == "__main__":
    sys.exit(main())
