#!/usr/bin/env python3
"""Frame pools for the recovery cases of the system test.

The cases pick flows from these pools by their flow hash (cache set or bucket) and arrange
the frames themselves, so each pool holds every kind of frame a case needs for each flow.
"""

import argparse
import os
import struct

from scapy.layers.inet import IP, TCP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

MIN_FRAME = 60
ROUTER = "02:4b:4e:00:00:01"
HOST = "02:00:00:00:10:01"
FLOWS = 4096

# The flow hash is linear in the key, so the pool's flows fill every cache set evenly with
# eight flows; the mates add 16 flows to each set for cases that evict
MATES = 8192

# TTL markers that the recovery firmware reads
TTL_NORMAL = 64
TTL_HANG = 13
TTL_DISCARD = 9
TTL_TWICE = 7


def frame_bytes(packet):
    data = bytes(packet)
    if len(data) < MIN_FRAME:
        data += b"\x00" * (MIN_FRAME - len(data))
    return data


def write_pcap(path, frames):
    with open(path, "wb") as out:
        out.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))
        for index, data in enumerate(frames):
            seconds, nanoseconds = divmod(index * 1000, 1000000000)
            out.write(struct.pack("<IIII", seconds, nanoseconds, len(data), len(data)))
            out.write(data)
    print(f"  {os.path.basename(path)}: {len(frames)} frames")


def flow_frame(index, flags, ttl, payload=0):
    src = f"10.20.{index >> 8}.{index & 0xFF}"
    packet = Ether(src=HOST, dst=ROUTER) / IP(src=src, dst="10.30.0.1", ttl=ttl) / \
        TCP(sport=1024 + index, dport=80, flags=flags, seq=7000 + index)
    if payload:
        packet = packet / Raw(bytes((index + i) & 0xFF for i in range(payload)))
    return frame_bytes(packet)


def flow_pool():
    """Six frames per flow: SYN, ACK, hang-marked ACK, discard-marked ACK, 300-byte ACK and
    an ACK marked for two outputs."""
    frames = []
    for index in range(FLOWS):
        frames.append(flow_frame(index, "S", TTL_NORMAL))
        frames.append(flow_frame(index, "A", TTL_NORMAL))
        frames.append(flow_frame(index, "A", TTL_HANG))
        frames.append(flow_frame(index, "A", TTL_DISCARD))
        frames.append(flow_frame(index, "PA", TTL_NORMAL, payload=300))
        frames.append(flow_frame(index, "A", TTL_TWICE))
    return frames


def syn_ack_pool(first, count):
    """SYN and ACK of each flow from first on."""
    frames = []
    for index in range(first, first + count):
        frames.append(flow_frame(index, "S", TTL_NORMAL))
        frames.append(flow_frame(index, "A", TTL_NORMAL))
    return frames


def mate_pool():
    """SYN and ACK of further flows."""
    return syn_ack_pool(FLOWS, MATES)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output directory")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print("recovery frame pools:")
    write_pcap(os.path.join(args.out, "recovery_pool.pcap"), flow_pool())
    write_pcap(os.path.join(args.out, "recovery_mates.pcap"), mate_pool())


if __name__ == "__main__":
    main()
