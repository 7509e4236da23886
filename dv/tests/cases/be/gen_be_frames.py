#!/usr/bin/env python3
"""Back-end edit cases, with the expected outputs computed by scapy."""

import struct
import sys
from pathlib import Path

from scapy.all import (ICMP, IP, TCP, UDP, ARP, Dot1AD, Dot1Q, Ether, ICMPv6EchoRequest, IPv6,
                       IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop, Raw)

MAC_A = "02:00:00:00:00:0a"
MAC_B = "02:00:00:00:00:0b"
NEW_DST_MAC = "0e:11:22:33:44:55"
NEW_SRC_MAC = "0e:66:77:88:99:aa"
TPIDS = (0x8100, 0x88A8)

# Bytes the editor must ignore are filled with this
JUNK = 0xA5


def mac_bytes(text):
    return bytes(int(part, 16) for part in text.split(":"))


def ip_bytes(text):
    if ":" in text:
        import socket
        return socket.inet_pton(socket.AF_INET6, text)
    return bytes(int(part) for part in text.split("."))


def bank_words(edit):
    """Bank words 8 to 23 at retire, as 16 little-endian words."""
    bank = bytearray([JUNK] * 64)
    if "saddr" in edit:
        value = ip_bytes(edit["saddr"])
        bank[0:len(value)] = value
    if "daddr" in edit:
        value = ip_bytes(edit["daddr"])
        bank[16:16 + len(value)] = value
    sport = edit.get("sport", 0x5a5a)
    dport = edit.get("dport", 0xa5a5)
    bank[32:36] = struct.pack("<HH", sport, dport)
    bank[36:40] = struct.pack("<HH", edit.get("tci", 0x1234), 0xA5A5)
    bank[40:46] = mac_bytes(NEW_DST_MAC)
    bank[48:54] = mac_bytes(NEW_SRC_MAC)
    return list(struct.unpack("<16I", bytes(bank)))


def result_word(dest, reason, edit):
    word = dest | (reason << 2)
    flags = {"dmac": 8, "smac": 9, "saddr": 10, "daddr": 11, "sport": 12, "dport": 13,
             "ttl": 14, "dscp": 15, "tci": 22, "pop": 23}
    for key, bit in flags.items():
        if key in edit:
            word |= 1 << bit
    if "dscp" in edit:
        word |= edit["dscp"] << 16
    return word


def tag_count(raw):
    count = 0
    while count < 2 and struct.unpack("!H", raw[12 + 4 * count:14 + 4 * count])[0] in TPIDS:
        count += 1
    return count


def layer_offset(packet, layer):
    return len(packet) - len(packet[layer])


def checksum_fields(packet):
    """(layer, field name, byte offset) of every checksum the editor may touch."""
    fields = []
    if IP in packet:
        fields.append((IP, "chksum", layer_offset(packet, IP) + 10))
    for layer, name, delta in ((TCP, "chksum", 16), (UDP, "chksum", 6),
                               (ICMPv6EchoRequest, "cksum", 2)):
        if layer in packet:
            fields.append((layer, name, layer_offset(packet, layer) + delta))
    return fields


def checksum_good(packet, layer, name):
    """Whether a dissected checksum matches scapy's own computation."""
    copy = packet.copy()
    setattr(copy[layer], name, None)
    rebuilt = Ether(bytes(copy))
    return getattr(rebuilt[layer], name) == getattr(packet[layer], name)


def apply_edits(raw, edit):
    """The edited frame, with scapy recomputing every checksum that was right."""
    if "pop" in edit and tag_count(raw) > 0:
        raw = raw[:12] + raw[16:]
    if "tci" in edit:
        raw = raw[:12] + struct.pack("!HH", 0x8100, edit["tci"]) + raw[12:]
    packet = Ether(raw)
    if "dmac" in edit:
        packet.dst = NEW_DST_MAC
    if "smac" in edit:
        packet.src = NEW_SRC_MAC

    # Decide which checksums were right before touching anything
    good = {(layer, name): checksum_good(packet, layer, name) for layer, name, _ in checksum_fields(packet)}
    l3 = packet[IP] if IP in packet else (packet[IPv6] if IPv6 in packet else None)
    if l3 is not None:
        if "saddr" in edit:
            l3.src = edit["saddr"]
        if "daddr" in edit:
            l3.dst = edit["daddr"]
        if "ttl" in edit:
            if IP in packet and l3.ttl > 0:
                l3.ttl -= 1
            if IPv6 in packet and l3.hlim > 0:
                l3.hlim -= 1
        if "dscp" in edit:
            if IP in packet:
                l3.tos = (edit["dscp"] << 2) | (l3.tos & 3)
            else:
                l3.tc = (edit["dscp"] << 2) | (l3.tc & 3)
    later_fragment = IP in packet and packet[IP].frag != 0
    for layer in (TCP, UDP):
        if layer in packet and not later_fragment:
            if "sport" in edit:
                packet[layer].sport = edit["sport"]
            if "dport" in edit:
                packet[layer].dport = edit["dport"]

    # Recompute, keeping a zero UDP checksum over IPv4 and noting the ones that were wrong
    wrong = []
    for layer, name, offset in checksum_fields(packet):
        if layer == UDP and IP in packet and packet[UDP].chksum == 0:
            continue
        if not good[(layer, name)]:
            wrong.append(offset)
        setattr(packet[layer], name, None)
    return bytes(Ether(bytes(packet))), wrong


def corrupt(raw, layer, name):
    """The frame with one checksum off by a fixed amount, and the offset and correct value."""
    packet = Ether(raw)
    offset = dict((lyr, off) for lyr, _, off in checksum_fields(packet))[layer]
    correct = struct.unpack("!H", raw[offset:offset + 2])[0]
    wrong = (correct + 0x1111) & 0xFFFF
    return raw[:offset] + struct.pack("!H", wrong) + raw[offset + 2:], offset, correct


def frame(packet, pad_to=60):
    raw = bytes(packet)
    return raw + bytes(max(0, pad_to - len(raw)))


def base_cases():
    v4 = dict(src="10.0.0.1", dst="192.168.7.9")
    v6 = dict(src="2001:db8::1", dst="2001:db8:ffff::42")
    tcp = TCP(sport=1234, dport=80, flags="PA", seq=1000) / Raw(b"GET / HTTP/1.1\r\n\r\n")
    udp = UDP(sport=5353, dport=53) / Raw(b"\x12\x34" * 20)
    eth = Ether(dst=MAC_B, src=MAC_A)
    nat4 = {"saddr": "100.64.1.2", "daddr": "198.51.100.200", "sport": 40000, "dport": 8080}
    nat6 = {"saddr": "2001:db8:aaaa::7", "daddr": "fd00::1234", "sport": 50000, "dport": 443}
    everything4 = dict(nat4, dmac=1, smac=1, ttl=1, dscp=46, tci=0x0064, pop=1)
    cases = [
        ("ipv4_tcp_plain", eth / IP(**v4) / tcp, 1, 0, {}),
        ("ipv4_tcp_macs", eth / IP(**v4) / tcp, 1, 0, {"dmac": 1, "smac": 1}),
        ("ipv4_tcp_nat", eth / IP(**v4) / tcp, 1, 0, nat4),
        ("ipv4_tcp_src_addr", eth / IP(**v4) / tcp, 1, 0, {"saddr": "172.16.5.4"}),
        ("ipv4_tcp_dst_port", eth / IP(**v4) / tcp, 1, 0, {"dport": 443}),
        ("ipv4_udp_nat", eth / IP(**v4) / udp, 1, 0, nat4),
        ("ipv4_udp_zero_checksum", eth / IP(**v4) / UDP(sport=7, dport=9, chksum=0) / Raw(b"x" * 30),
         1, 0, nat4),
        ("ipv4_icmp_addr", eth / IP(**v4) / ICMP(id=77, seq=3) / Raw(b"ping" * 8), 1, 0, nat4),
        ("ipv4_ttl", eth / IP(ttl=64, **v4) / tcp, 1, 0, {"ttl": 1}),
        ("ipv4_ttl_zero", eth / IP(ttl=0, **v4) / tcp, 1, 0, {"ttl": 1}),
        ("ipv4_ttl_one", eth / IP(ttl=1, **v4) / udp, 1, 0, {"ttl": 1}),
        ("ipv4_dscp_ecn", eth / IP(tos=0x03, **v4) / tcp, 1, 0, {"dscp": 10}),
        ("ipv4_options_nat", eth / IP(options=b"\x94\x04\x00\x00", **v4) / tcp, 1, 0, nat4),
        ("ipv4_padded_nat", eth / IP(**v4) / TCP(sport=1, dport=2, flags="S"), 1, 0, nat4),
        ("ipv4_later_fragment", eth / IP(frag=100, proto=6, **v4) / Raw(bytes(range(40))), 1, 0,
         dict(nat4, ttl=1)),
        ("ipv4_first_fragment", eth / IP(flags="MF", **v4) / TCP(sport=99, dport=100) / Raw(b"a" * 64),
         1, 0, nat4),
        ("ipv6_tcp_nat", eth / IPv6(**v6) / tcp, 1, 0, nat6),
        ("ipv6_udp_ports_hlim", eth / IPv6(hlim=9, **v6) / udp, 1, 0, {"sport": 1, "dport": 2, "ttl": 1}),
        ("ipv6_icmpv6_addr", eth / IPv6(**v6) / ICMPv6EchoRequest(id=5, seq=6, data=b"abcdefgh"), 1, 0,
         nat6),
        ("ipv6_dscp_ecn", eth / IPv6(tc=0x01, **v6) / tcp, 1, 0, {"dscp": 0x2e}),
        ("ipv6_ext_headers_nat", eth / IPv6(**v6) / IPv6ExtHdrHopByHop() / IPv6ExtHdrDestOpt() / tcp, 1, 0,
         nat6),
        ("vlan_push", eth / IP(**v4) / udp, 1, 0, {"tci": 0x2007}),
        ("vlan_push_short", eth / IP(**v4) / TCP(sport=3, dport=4, flags="A"), 1, 0, {"tci": 0x0001}),
        ("vlan_pop", eth / Dot1Q(vlan=100) / IP(**v4) / tcp, 1, 0, {"pop": 1}),
        ("vlan_pop_outer", Ether(dst=MAC_B, src=MAC_A, type=0x88A8) / Dot1AD(vlan=10, type=0x8100) /
         Dot1Q(vlan=20) / IPv6(**v6) / udp, 1, 0, dict(nat6, pop=1)),
        ("vlan_pop_short", eth / Dot1Q(vlan=5) / IP(**v4) / TCP(sport=3, dport=4, flags="A"), 1, 0,
         {"pop": 1}),
        ("vlan_replace", eth / Dot1Q(vlan=100) / IP(**v4) / tcp, 1, 0, {"pop": 1, "tci": 0x0fff}),
        ("vlan_pop_untagged", eth / IP(**v4) / tcp, 1, 0, {"pop": 1, "dmac": 1}),
        ("arp_skips_l3", eth / ARP(psrc="10.0.0.1", pdst="10.0.0.2"), 1, 0,
         dict(nat4, ttl=1, dscp=1, dmac=1)),
        ("everything_ipv4", eth / Dot1Q(vlan=3) / IP(ttl=20, tos=0x02, **v4) / tcp, 1, 0, everything4),
        ("everything_ipv6", Ether(dst=MAC_B, src=MAC_A, type=0x88A8) / Dot1AD(vlan=10, type=0x8100) /
         Dot1Q(vlan=20) / IPv6(hlim=5, **v6) / udp, 1, 0,
         dict(nat6, dmac=1, smac=1, ttl=1, dscp=7, tci=0xe00a, pop=1)),
        ("host_punt_edited", eth / IP(**v4) / tcp, 2, 17, nat4),
        ("drop_dest0", eth / IP(**v4) / tcp, 0, 0, nat4),
        ("drop_dest3", eth / IP(**v4) / tcp, 3, 0, nat4),
    ]
    return cases


def broken_cases():
    """Frames whose incoming checksum is wrong, so the error must survive the edit."""
    v4 = dict(src="10.9.8.7", dst="10.1.2.3")
    v6 = dict(src="fe80::1", dst="fe80::2")
    eth = Ether(dst=MAC_B, src=MAC_A)
    tcp = TCP(sport=1111, dport=2222) / Raw(b"z" * 33)
    nat = {"saddr": "1.2.3.4", "daddr": "5.6.7.8", "sport": 9, "dport": 10}
    return [
        ("bad_tcp_nat", frame(eth / IP(**v4) / tcp), TCP, "chksum", nat),
        ("bad_ip_header_ttl", frame(eth / IP(ttl=33, **v4) / tcp), IP, "chksum", {"ttl": 1, "dscp": 3}),
        ("bad_udp6_ports", frame(eth / IPv6(**v6) / UDP(sport=5, dport=6) / Raw(b"q" * 21)), UDP, "chksum",
         {"sport": 77, "daddr": "fe80::99"}),
    ]


def zero_sum_case(name, build, layer, target, edit_for):
    """A port rewrite whose new checksum lands on a one's-complement zero.

    With the port at zero the checksum is ~S, and a port of ~S brings the sum to 0xFFFF.
    """
    raw = frame(build())
    expected, _ = apply_edits(raw, edit_for(0))
    port = Ether(expected)[layer].chksum
    edit = edit_for(port)
    expected, _ = apply_edits(raw, edit)
    if port == 0 or Ether(expected)[layer].chksum != target:
        raise RuntimeError(f"port {port} does not give checksum {target:#x} for {name}")
    return (name, raw, 1, 0, edit, expected, [])


def hex_of(data):
    return data.hex() if data else "-"


def main():
    out_dir = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    out_dir.mkdir(parents=True, exist_ok=True)
    rows = []

    print("gen_be_frames: edit cases")
    for name, packet, dest, reason, edit in base_cases():
        raw = frame(packet)
        expected, wrong = apply_edits(raw, edit)
        assert not wrong, name
        rows.append((name, raw, dest, reason, edit, expected if dest in (1, 2) else b"", []))

    print("gen_be_frames: wrong incoming checksums")
    for name, raw, layer, field, edit in broken_cases():
        bad, offset, correct = corrupt(raw, layer, field)
        expected, wrong = apply_edits(bad, edit)
        assert len(wrong) == 1, name
        rows.append((name, bad, 1, 0, edit, expected, [(wrong[0], offset, correct)]))

    print("gen_be_frames: checksums that land on zero")
    v4 = dict(src="10.0.0.5", dst="10.0.0.6")
    rows.append(zero_sum_case(
        "udp_checksum_becomes_ffff",
        lambda: Ether(dst=MAC_B, src=MAC_A) / IP(**v4) / UDP(sport=1000, dport=2000) / Raw(b"k" * 24),
        UDP, 0xFFFF, lambda port: {"dport": port}))
    rows.append(zero_sum_case(
        "tcp_checksum_becomes_zero",
        lambda: Ether(dst=MAC_B, src=MAC_A) / IP(**v4) / TCP(sport=1000, dport=2000) / Raw(b"k" * 24),
        TCP, 0x0000, lambda port: {"sport": port}))

    lines = []
    for name, raw, dest, reason, edit, expected, wrong in rows:
        words = " ".join(f"{word:08x}" for word in bank_words(edit))
        wrong_text = ",".join(f"{out}:{inp}:{correct:04x}" for out, inp, correct in wrong) or "-"
        lines.append(f"{name} {result_word(dest, reason, edit):08x} {words} {hex_of(raw)} "
                     f"{hex_of(expected)} {wrong_text}")
    (out_dir / "edit_cases.txt").write_text("# Generated by dv/tests/cases/be/gen_be_frames.py\n" +
                                            "\n".join(lines) + "\n")
    print(f"gen_be_frames: {len(lines)} cases in {out_dir / 'edit_cases.txt'}")


if __name__ == "__main__":
    main()
