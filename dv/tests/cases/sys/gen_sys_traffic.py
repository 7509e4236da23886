#!/usr/bin/env python3
"""System test traffic for the top-level testbench and the reference model."""

import argparse
import os
import random
import struct
import sys

from scapy.layers.inet import ICMP, IP, TCP, UDP
from scapy.layers.inet6 import ICMPv6EchoRequest, IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

MIN_FRAME = 60
ROUTER = "02:4b:4e:00:00:01"
HOST = "02:00:00:00:10:01"


def frame_bytes(packet):
    data = bytes(packet)
    if len(data) < MIN_FRAME:
        data += b"\x00" * (MIN_FRAME - len(data))
    return data


def write_pcap(path, frames):
    # Nanosecond pcap, one record per frame 1 us apart; the testbench sets its own times
    with open(path, "wb") as out:
        out.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))
        for index, data in enumerate(frames):
            seconds, nanoseconds = divmod(index * 1000, 1000000000)
            out.write(struct.pack("<IIII", seconds, nanoseconds, len(data), len(data)))
            out.write(data)
    print(f"  {os.path.basename(path)}: {len(frames)} frames")


def ether():
    return Ether(src=HOST, dst=ROUTER)


def tcp_frame(src, dst, sport, dport, flags, payload=0, seq=1000, tos=0):
    packet = ether() / IP(src=src, dst=dst, tos=tos) / TCP(sport=sport, dport=dport, flags=flags, seq=seq)
    if payload:
        packet = packet / Raw(bytes((seq + i) & 0xFF for i in range(payload)))
    return frame_bytes(packet)


def udp_frame(src, dst, sport, dport, payload=18, tos=0, ttl=64):
    packet = ether() / IP(src=src, dst=dst, tos=tos, ttl=ttl) / UDP(sport=sport, dport=dport)
    return frame_bytes(packet / Raw(bytes(i & 0xFF for i in range(payload))))


def fwd_clean(rng):
    """IPv4 forwarding: routed, unrouted, expiring, tagged, IPv6 and ARP frames."""
    frames = []
    routed = ["10.1.2.3", "20.0.0.9", "100.64.1.1", "172.16.5.5", "192.168.1.20", "198.51.100.7",
              "203.0.113.9", "1.1.1.1", "8.8.8.8", "9.9.9.9"]
    unrouted = ["11.0.0.1", "50.5.5.5", "224.0.0.5"]
    for index in range(300):
        kind = rng.random()
        size = rng.choice([18, 18, 18, 100, 300, 700, 1400, 4000])
        if kind < 0.55:
            frames.append(udp_frame("10.9.8.7", rng.choice(routed), 1000 + index, 53, payload=size,
                                    ttl=rng.choice([64, 64, 64, 2])))
        elif kind < 0.65:
            frames.append(tcp_frame("10.9.8.7", rng.choice(routed), 2000 + index, 80, "A", payload=size))
        elif kind < 0.70:
            frames.append(frame_bytes(ether() / IP(src="10.0.0.1", dst=rng.choice(routed)) /
                                      ICMP(type=8, id=index, seq=1) / Raw(b"ping" * 8)))
        elif kind < 0.75:
            frames.append(udp_frame("10.9.8.7", rng.choice(unrouted), 3000, 53))
        elif kind < 0.80:
            frames.append(udp_frame("10.9.8.7", rng.choice(routed), 3000, 53, ttl=rng.choice([0, 1])))
        elif kind < 0.87:
            packet = ether() / Dot1Q(vlan=100 + index % 7) / IP(src="10.2.2.2", dst=rng.choice(routed)) / \
                UDP(sport=4000, dport=4001) / Raw(bytes(size))
            frames.append(frame_bytes(packet))
        elif kind < 0.93:
            packet = ether() / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP(sport=5, dport=6) / Raw(bytes(40))
            frames.append(frame_bytes(packet))
        else:
            frames.append(frame_bytes(Ether(src=HOST, dst="ff:ff:ff:ff:ff:ff") /
                                      ARP(psrc="10.0.0.1", pdst="10.0.0.2")))
    return frames


def srtcm_clean(rng):
    """srTCM marking: 32 flows in bursts that exhaust some buckets, DSCP pre-colors."""
    flows = []
    for index in range(32):
        if index % 4 == 3:
            flows.append(("v6", f"2001:db8::{index + 1:x}", f"2001:db8:1::{index + 7:x}", 7000 + index))
        else:
            flows.append(("v4", f"10.3.{index}.1", f"192.0.2.{index + 1}", 7000 + index))
    frames = []
    for index in range(480):
        family, src, dst, port = flows[rng.randrange(len(flows))] if index % 6 else flows[index % 3]
        tos = rng.choice([0, 0, 10 << 2, 12 << 2, 14 << 2, 22 << 2])
        size = rng.choice([18, 200, 900, 1400])
        if family == "v4":
            packet = ether() / IP(src=src, dst=dst, tos=tos) / UDP(sport=port, dport=9000) / Raw(bytes(size))
        else:
            packet = ether() / IPv6(src=src, dst=dst, tc=tos) / TCP(sport=port, dport=9000, flags="A") / \
                Raw(bytes(size))
        frames.append(frame_bytes(packet))
    return frames


def session(src, dst, sport, dport, data, ending):
    """One TCP connection: handshake, data both ways, and a FIN or RST."""
    forward = [tcp_frame(src, dst, sport, dport, "S", seq=100)]
    forward.append(tcp_frame(dst, src, dport, sport, "SA", seq=500))
    forward.append(tcp_frame(src, dst, sport, dport, "A", seq=101))
    for index in range(data):
        if index % 2:
            forward.append(tcp_frame(dst, src, dport, sport, "PA", payload=100 + 37 * index, seq=501 + index))
        else:
            forward.append(tcp_frame(src, dst, sport, dport, "PA", payload=60 + 53 * index, seq=102 + index))
    forward.append(tcp_frame(src, dst, sport, dport, ending, seq=900))
    return forward


def fw_tcp(rng):
    """Firewall: interleaved TCP sessions with SYN, data, FIN and RST, plus other classes."""
    streams = []
    for index in range(12):
        inside = f"10.0.{index}.5"
        if index % 3 == 0:
            streams.append(session(inside, f"10.1.{index}.9", 40000 + index, 22, 4, "FA"))
        elif index % 3 == 1:
            streams.append(session(inside, f"203.0.113.{index}", 41000 + index, 443, 5, "R"))
        else:
            streams.append(session(inside, f"198.51.100.{index + 20}", 42000 + index, 80, 3, "FA"))

    # Refused from outside, stray data and a repeated SYN
    streams.append([tcp_frame("203.0.113.50", "10.0.0.5", 5555, 22, "S")])
    streams.append([tcp_frame("10.0.7.7", "203.0.113.60", 6000, 80, "PA", payload=50)])
    streams.append([tcp_frame("10.0.8.8", "10.1.8.8", 6001, 80, "S"), tcp_frame("10.0.8.8", "10.1.8.8", 6001, 80, "S")])

    # Other classes by rule
    others = [udp_frame("10.0.0.9", "8.8.8.8", 5353, 53),
              frame_bytes(ether() / IP(src="10.0.0.9", dst="8.8.4.4") / ICMP(type=8, id=7, seq=1)),
              frame_bytes(ether() / IPv6(src="2001:db8::5", dst="2001:db8::6") / TCP(sport=1, dport=2, flags="S")),
              frame_bytes(ether() / IPv6(src="2001:db8::5", dst="2001:db8::6") / ICMPv6EchoRequest(id=3)),
              frame_bytes(Ether(src=HOST, dst="ff:ff:ff:ff:ff:ff") / ARP(psrc="10.0.0.1", pdst="10.0.0.2")),
              frame_bytes(ether() / IP(src="10.0.0.9", dst="8.8.4.4", proto=47) / Raw(bytes(30)))]
    streams.append(others)

    # Interleave the streams, keeping each one's order
    frames = []
    positions = [0] * len(streams)
    while any(positions[i] < len(streams[i]) for i in range(len(streams))):
        choice = rng.choice([i for i in range(len(streams)) if positions[i] < len(streams[i])])
        frames.append(streams[choice][positions[choice]])
        positions[choice] += 1
    return frames


def malformed(rng):
    """Malformed headers, bad checksums, truncated frames and receive drops between clean frames."""
    good = udp_frame("10.1.1.1", "10.2.2.2", 1111, 2222)
    cases = []

    # Truncated L2 and VLAN depth
    cases.append(bytes(ether())[:12] + b"\x81\x00\x00")
    cases.append(frame_bytes(ether() / Dot1Q(vlan=1) / Dot1Q(vlan=2) / Dot1Q(vlan=3) / IP(dst="10.2.2.2") / UDP()))

    # IPv4 header faults
    ip = bytearray(bytes(ether() / IP(src="10.1.1.1", dst="10.2.2.2") / UDP(sport=1, dport=2) / Raw(bytes(20))))
    wrong_version = bytearray(ip)
    wrong_version[14] = 0x65
    cases.append(bytes(wrong_version))
    short_ihl = bytearray(ip)
    short_ihl[14] = 0x44
    cases.append(bytes(short_ihl))
    bad_sum = bytearray(ip)
    bad_sum[24] ^= 0xFF
    cases.append(bytes(bad_sum))
    cases.append(frame_bytes(ether() / IP(src="10.1.1.1", dst="10.2.2.2", len=400) / UDP() / Raw(bytes(10))))
    cases.append(frame_bytes(ether() / IP(src="10.1.1.1", dst="10.2.2.2", len=16) / Raw(bytes(30))))
    cases.append(bytes(ether() / IP(src="10.1.1.1", dst="10.2.2.2"))[:20] + bytes(40))

    # IPv6 faults
    cases.append(frame_bytes(ether() / IPv6(src="2001:db8::1", dst="2001:db8::2", plen=500) / UDP()))
    wrong_v6 = bytearray(frame_bytes(ether() / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP()))
    wrong_v6[14] = 0x45
    cases.append(bytes(wrong_v6))

    # L4 faults
    cases.append(frame_bytes(ether() / IP(src="10.1.1.1", dst="10.2.2.2", proto=6) / Raw(bytes(10))))
    tcp = bytearray(bytes(ether() / IP(src="10.1.1.1", dst="10.2.2.2") / TCP(sport=5, dport=6) / Raw(bytes(10))))
    tcp[46] = 0x30
    cases.append(bytes(tcp))
    cases.append(frame_bytes(ether() / IP(src="10.1.1.1", dst="10.2.2.2") / UDP(sport=5, dport=6, len=4) / Raw(bytes(20))))
    cases.append(frame_bytes(ether() / IP(src="10.1.1.1", dst="10.2.2.2", proto=1) / Raw(bytes(4))))
    bad_l4 = bytearray(udp_frame("10.1.1.1", "10.2.2.2", 7, 8))
    bad_l4[40] ^= 0x55
    cases.append(bytes(bad_l4))
    bad_tcp = bytearray(tcp_frame("10.0.1.1", "10.0.2.2", 7, 8, "S"))
    bad_tcp[50] ^= 0x0F
    cases.append(bytes(bad_tcp))

    # Receive drops: runt, oversize
    cases.append(bytes(udp_frame("10.1.1.1", "10.2.2.2", 1, 2))[:50])
    cases.append(udp_frame("10.1.1.1", "10.2.2.2", 1, 2, payload=9300))

    frames = []
    for case in cases:
        frames.append(good)
        frames.append(case)
    frames.append(good)
    return frames


def table_full(rng):
    """Firewall with one bucket: the ninth and tenth SYN find no free slot."""
    frames = []
    for index in range(10):
        frames.append(tcp_frame(f"10.0.9.{index + 1}", f"10.1.9.{index + 1}", 30000 + index, 80, "S"))
    for index in range(10):
        frames.append(tcp_frame(f"10.0.9.{index + 1}", f"10.1.9.{index + 1}", 30000 + index, 80, "A", payload=20))
    frames.append(tcp_frame("10.0.9.1", "10.1.9.1", 30000, 80, "R"))
    frames.append(tcp_frame("10.0.9.11", "10.1.9.11", 30011, 80, "S"))
    frames.append(tcp_frame("10.0.9.11", "10.1.9.11", 30011, 80, "A", payload=20))
    return frames


def flow_addresses(flow):
    return f"10.{(flow >> 16) & 0xFF}.{(flow >> 8) & 0xFF}.{flow & 0xFF}", f"10.200.{(flow >> 8) & 0xFF}.{flow & 0xFF}"


def plain_flow(flow, flags):
    src, dst = flow_addresses(flow)
    return tcp_frame(src, dst, 1024 + flow % 50000, 80, flags)


# Target (a) flow mixes. In the translated mix one flow in 40 leaves the inside network to its
# own server and is source-translated, and one flow in 3 carries an AF class, which the
# firewall remarks by its meter color. The marked mix has no translated flow and one AF flow
# in 4. The other flows stay between inside hosts with DSCP 0.
AF_DSCPS = [10, 12, 14, 18, 20, 22, 26, 28, 30, 34, 36, 38]


def flow_mix(translated_every, af_every):
    def build(flow, flags):
        src, dst = flow_addresses(flow)
        port = 80
        if translated_every and flow % translated_every == 7:
            dst = f"203.0.{(flow >> 8) & 0xFF}.{flow & 0xFF}"
            port = 443
        tos = 0
        if flow % af_every == 0:
            tos = AF_DSCPS[(flow // af_every) % len(AF_DSCPS)] << 2
        return tcp_frame(src, dst, 1024 + flow % 50000, port, flags, tos=tos)
    return build


def mix_counts(flows, translated_every, af_every):
    translated = sum(1 for flow in range(flows) if translated_every and flow % translated_every == 7)
    marked = sum(1 for flow in range(flows) if flow % af_every == 0)
    return translated, marked


def shaped(flows, packets_per_flow, live, seed, build=plain_flow):
    """Firewall TCP flows of 64-byte frames. Each flow opens with a SYN and then sends
    packets_per_flow ACKs. At most live flows are open at once, visited round-robin, so a
    flow's packets are about live frames apart."""
    rng = random.Random(seed)
    templates = {}

    def template(flow, flags):
        key = (flow, flags)
        if key not in templates:
            templates[key] = build(flow, flags)
        return templates[key]

    frames = []
    warmups = 0
    active = []
    remaining = {}
    next_flow = 0
    while next_flow < flows or active:
        while len(active) < live and next_flow < flows:
            active.append(next_flow)
            remaining[next_flow] = packets_per_flow
            frames.append(template(next_flow, "S"))
            warmups += 1
            next_flow += 1
        order = list(active)
        rng.shuffle(order)
        for flow in order:
            frames.append(template(flow, "A"))
            remaining[flow] -= 1
            if remaining[flow] == 0:
                active.remove(flow)
                del templates[(flow, "A")]
                del templates[(flow, "S")]
    return frames, warmups


def staggered(flows, packets_per_flow, live, seed, build=plain_flow):
    """Firewall TCP flows of 64-byte frames with new flows spread through the run. live slots
    are visited in one fixed random order, one frame per slot in each round, so every flow's
    frames are live frames apart. A slot sends its flow's SYN in one round and an ACK in each
    later round, and opens the next flow in the round after its flow's last ACK. The first
    flows get between half and one and a half times packets_per_flow ACKs, so flows end and
    open in every round instead of all at once. Once every flow is open, a slot whose flow
    has sent its ACKs goes on sending ACKs of that flow, and the run ends after the round in
    which flows times packets_per_flow ACKs have been sent. The first round opens every slot
    and is the warm-up."""
    rng = random.Random(seed)
    slots = []
    next_flow = 0
    for index in range(min(live, flows)):
        budget = packets_per_flow // 2 + 1 + (index * packets_per_flow) // live
        slots.append([next_flow, budget, True])
        next_flow += 1
    rng.shuffle(slots)

    # Build each flow's ACK once, because scapy is slow
    acks_of = {}
    frames = []
    acks = 0
    while acks < flows * packets_per_flow:
        for slot in slots:
            flow, budget, opening = slot
            if opening:
                frames.append(build(flow, "S"))
                acks_of[flow] = build(flow, "A")
                slot[2] = False
                continue
            frames.append(acks_of[flow])
            acks += 1
            slot[1] = budget - 1
            if slot[1] <= 0 and next_flow < flows:
                del acks_of[flow]
                slot[:] = [next_flow, packets_per_flow, True]
                next_flow += 1
    return frames, len(slots)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output folder")
    parser.add_argument("--large", action="store_true", help="also write the target (a) traffic")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print(f"writing system traffic to {args.out}")

    for name, builder, seed in [("fwd_clean", fwd_clean, 11), ("srtcm_clean", srtcm_clean, 12),
                                ("fw_tcp", fw_tcp, 13), ("malformed", malformed, 14),
                                ("table_full", table_full, 15)]:
        write_pcap(os.path.join(args.out, name + ".pcap"), builder(random.Random(seed)))

    # Target (c): all hits after a warm-up, and hits behind new flows
    frames, _ = shaped(256, 16, 256, 21)
    write_pcap(os.path.join(args.out, "target_c_hits.pcap"), frames)
    frames, _ = shaped(512, 8, 64, 22)
    write_pcap(os.path.join(args.out, "target_c_mixed.pcap"), frames)

    # Target (c) on the shape of the target (a) traffic, with fewer flows
    frames, warmups = staggered(3000, 20, 1024, 25)
    write_pcap(os.path.join(args.out, "target_c_spread.pcap"), frames)
    print(f"  target_c_spread: {warmups} SYN warm-up frames, {len(frames) - warmups} measured")

    # Target (b): one data packet for each of many flows that the testbench preloads into DRAM
    rng = random.Random(23)
    frames = []
    for flow in rng.sample(range(60000), 4000):
        src, dst = flow_addresses(flow)
        frames.append(tcp_frame(src, dst, 1024 + flow % 50000, 80, "A"))
    write_pcap(os.path.join(args.out, "target_b.pcap"), frames)

    # Target (a): 200,000 measured packets over 10,000 flows of the marked mix, the same with
    # the translated mix, and the translated mix opened in bursts of 1,024 SYNs, one burst
    # every 20 rounds
    if args.large:
        for name, translated_every, af_every in (("target_a", 0, 4), ("target_a_translated", 40, 3)):
            frames, warmups = staggered(10000, 20, 1024, 24, flow_mix(translated_every, af_every))
            write_pcap(os.path.join(args.out, f"{name}.pcap"), frames)
            syns = sum(1 for frame in frames if frame[47] == 0x02)
            translated, marked = mix_counts(10000, translated_every, af_every)
            print(f"  {name}: {warmups} SYN warm-up frames, {len(frames) - warmups} measured, {syns} SYNs, "
                  f"{translated} translated flows, {marked} AF flows")
        frames, warmups = shaped(10000, 20, 1024, 24, flow_mix(40, 3))
        write_pcap(os.path.join(args.out, "target_a_bursts.pcap"), frames)
        print(f"  target_a_bursts: {warmups} SYN frames, {len(frames) - warmups} ACKs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
