#!/usr/bin/env python3
"""Translated-flow traffic for the system test."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_sys_traffic import frame_bytes, ether, tcp_frame, udp_frame, write_pcap  # noqa: E402

from scapy.layers.inet import ICMP, IP  # noqa: E402
from scapy.packet import Raw  # noqa: E402

# Placeholder destination of a server frame, replaced by the translated tuple
TRANSLATED = ("192.0.2.255", 1)

# Published service of the firewall and the inside server behind it
SERVICE = ("198.51.100.1", 80)
SERVICE_INSIDE = ("10.0.0.80", 8080)


class Script:
    """Frames of one case with their steps."""

    def __init__(self):
        self.frames = []
        self.steps = []
        self.phase = 0

    def add(self, stream, frame, after=-1, wait=0, reply_to=-1):
        self.frames.append(frame)
        self.steps.append((len(self.frames) - 1, stream, after, wait, reply_to, self.phase))
        return len(self.frames) - 1

    # A step line holds the frame's index in the pcap, its stream, the frame whose outputs must
    # all have left the block before it is sent (-1 for none), the cycles to wait after that,
    # the frame whose first output's source address and port become its destination, and the
    # phase of the case in which it is sent
    def write(self, out, name):
        write_pcap(os.path.join(out, name + ".pcap"), self.frames)
        with open(os.path.join(out, name + ".steps"), "w") as steps:
            for step in self.steps:
                steps.write(" ".join(str(field) for field in step) + "\n")


class Session:
    """One TCP connection seen from both sides. The client opens it. For a source-translated
    session the server's frames go to the translated tuple of the client's SYN, and a
    published service answers from the inside server behind it."""

    def __init__(self, script, stream, client, server, translated, start_after=-1):
        self.script = script
        self.stream = stream
        self.client = client
        self.server = server
        self.answer = SERVICE_INSIDE if server == SERVICE else server
        self.translated = translated
        self.syn = -1
        self.last = start_after
        self.last_side = None
        self.seq = {"client": 100, "server": 5000}

    def send(self, side, flags, payload=0, wait=0, after=None):
        if side == "client":
            src, dst = self.client, self.server
        else:
            src, dst = self.answer, TRANSLATED if self.translated else self.client
        frame = tcp_frame(src[0], dst[0], src[1], dst[1], flags, payload=payload, seq=self.seq[side])
        self.seq[side] += max(payload, 1)

        # A frame of the other side waits until the previous frame has left the block, unless
        # the caller names the frame it waits for
        if after is None:
            after = self.last if side != self.last_side else -1
            if self.last_side is None:
                after = self.last
        reply_to = self.syn if side == "server" and self.translated else -1
        index = self.script.add(self.stream, frame, after, wait, reply_to)
        if flags == "S" and side == "client":
            self.syn = index
        self.last = index
        self.last_side = side
        return index

    def open(self, data):
        self.send("client", "S")
        self.send("server", "SA")
        self.send("client", "A")
        for number in range(data):
            side = "client" if number % 3 != 2 else "server"
            self.send(side, "PA", payload=40 + 23 * number)


def background(rng, count, base_port):
    """Frames that need no state: UDP and ICMP pass, stray TCP is dropped."""
    frames = []
    for index in range(count):
        kind = rng.random()
        size = rng.choice([18, 18, 60, 200, 600])
        if kind < 0.6:
            frames.append(udp_frame(f"10.7.{index % 50}.3", "8.8.8.8", base_port + index, 53, payload=size))
        elif kind < 0.75:
            frames.append(frame_bytes(ether() / IP(src="10.7.0.9", dst="8.8.4.4") /
                                      ICMP(type=8, id=index, seq=1) / Raw(b"ping" * 4)))
        else:
            frames.append(tcp_frame("203.0.113.200", "10.7.1.1", 7000 + index % 100, 22, "A"))
    return frames


def sessions_case(out):
    """Source- and destination-translated sessions, closed by FIN from either side first or
    by RST from either side, with untranslated sessions and background frames in between."""
    rng = random.Random(31)
    script = Script()
    fill = [script.add(0, frame) for frame in background(rng, 900, 30000)]
    stream = 1
    sessions = []

    # Source NAT: the four endings in turn
    for number in range(16):
        client = (f"10.1.{number}.{10 + number}", 20000 + number)
        server = (f"203.0.113.{number + 1}", 1000 + number)
        sessions.append((Session(script, stream, client, server, True, fill[40 * number]), number % 4))
        stream += 1

    # Destination NAT of the published service
    for number in range(4):
        client = (f"198.18.{number}.9", 30000 + number)
        sessions.append((Session(script, stream, client, SERVICE, False, fill[40 * number + 20]), number % 4))
        stream += 1

    # Untranslated sessions inside, with a FIN from each side
    for number in range(4):
        client = (f"10.2.{number}.5", 40000 + number)
        server = (f"10.3.{number}.6", 2000 + number)
        sessions.append((Session(script, stream, client, server, False, fill[40 * number + 30]), 0))
        stream += 1

    # Open every session, then end each one. The testbench interleaves the streams.
    for session, ending in sessions:
        session.open(3 + ending)
    for session, ending in sessions:
        if ending == 0:
            session.send("client", "FA")
            session.send("server", "FA")
            session.send("client", "A")
        elif ending == 1:
            session.send("server", "FA")
            session.send("client", "FA")
            session.send("server", "A")
        elif ending == 2:
            session.send("client", "RA")
            session.send("server", "PA", payload=30)
        else:
            session.send("server", "R")
            session.send("client", "PA", payload=30)
    script.write(out, "nat_sessions")


def full_bucket_case(out):
    """One bucket of eight slots: a pair onto an original-direction entry, pairs that fill the
    bucket, a pair into the full bucket and a SYN that finds it full."""
    script = Script()
    previous = [-1]

    def session(client, server, translated):
        item = Session(script, 1, client, server, translated, previous[0])
        return item

    def step(item, side, flags, payload=0):
        previous[0] = item.send(side, flags, payload)
        item.last = previous[0]

    # An inside server that opens a translated connection to an outside client
    inside_out = session(SERVICE_INSIDE, ("203.0.113.7", 5555), True)
    step(inside_out, "client", "S")
    step(inside_out, "server", "SA")

    # The same outside client to the published service: its pair key is the key above, so
    # the pair fails and the inside server's answer reaches the first connection's entry
    published = session(("203.0.113.7", 5555), SERVICE, False)
    step(published, "client", "S")
    step(published, "server", "SA")

    # Two more translated connections fill the bucket, and a third one's pair finds it full
    filling = [session((f"10.4.{n}.4", 41000 + n), (f"203.0.113.{40 + n}", 3000 + n), True) for n in range(3)]
    for item in filling:
        step(item, "client", "S")
    for item in filling:
        step(item, "server", "SA")
        step(item, "client", "A")

    # A new connection finds the bucket full
    late = session(("10.4.9.9", 41999), ("203.0.113.99", 3999), True)
    step(late, "client", "S")
    script.write(out, "nat_full_bucket")


def full_bucket_min_case(out):
    """The smallest traffic that shows the stall of nat_full_bucket: two translated SYNs of one
    bucket sent back to back, and the second connection's server answer."""
    script = Script()
    first = Session(script, 1, ("10.4.1.4", 41001), ("203.0.113.41", 3001), True)
    second = Session(script, 2, ("10.4.2.4", 41002), ("203.0.113.42", 3002), True)
    first.send("client", "S")
    second.send("client", "S")
    second.send("server", "SA")
    script.write(out, "nat_full_bucket_min")


def poisoned_reply_case(out):
    """One translated connection. Phase 0 opens it and carries data both ways, so that both
    entries are on chip. The testbench then poisons the reply entry, and phase 1 is a server
    frame that finds it poisoned. The testbench poisons the original entry too, and in phase 2
    the client sends its SYN again, whose relearn carries a pair that relearns the reply entry,
    and the connection goes on and closes."""
    script = Script()
    item = Session(script, 1, ("10.9.1.1", 42001), ("203.0.113.77", 4000), True)
    item.open(2)
    item.send("server", "PA", payload=32)
    script.phase = 1
    item.send("server", "PA", payload=48)
    script.phase = 2
    item.send("client", "S")
    item.send("server", "SA")
    item.send("client", "A")
    item.send("server", "PA", payload=20)
    item.send("client", "FA")
    item.send("server", "FA")
    item.send("client", "A")
    script.write(out, "nat_poisoned_reply")


def fin_outside_first_case(out):
    """Connections closed by both FINs, in phase 0: source-translated ones whose server closes
    first, with and without a separate ACK of its FIN, one to the published service whose client
    closes first, an inside client that closes first with and without a separate ACK, and an
    untranslated connection. The client of two connections sends one more ACK after the close.
    Phase 1 is one UDP frame that moves the block's stamp past the closing timeout, and in phase
    2, after the testbench has aged out the closing entries, each translated connection's client
    and server send one more ACK, which find no entry."""
    rng = random.Random(43)
    script = Script()
    fill = [script.add(0, frame) for frame in background(rng, 60, 32000)]
    endings = {
        "server_first": [("server", "FA"), ("client", "FA"), ("server", "A")],
        "server_first_acked": [("server", "FA"), ("client", "A"), ("client", "FA"), ("server", "A")],
        "client_first": [("client", "FA"), ("server", "FA"), ("client", "A")],
        "client_first_acked": [("client", "FA"), ("server", "A"), ("server", "FA"), ("client", "A")],
    }
    sessions = [
        (("10.11.0.1", 43001), ("203.0.113.81", 5001), True, "server_first", True),
        (("10.11.0.2", 43002), ("203.0.113.82", 5002), True, "server_first_acked", False),
        (("198.18.9.9", 43003), SERVICE, False, "client_first_acked", True),
        (("10.11.0.4", 43004), ("203.0.113.84", 5004), True, "client_first_acked", False),
        (("10.11.0.5", 43005), ("10.12.0.5", 5005), False, "server_first", False),
        (("10.11.0.6", 43006), ("203.0.113.86", 5006), True, "client_first", False),
    ]
    items = []
    for number, (client, server, translated, ending, stray) in enumerate(sessions):
        item = Session(script, 1 + number, client, server, translated, fill[10 * number])
        item.open(2)
        for side, flags in endings[ending]:
            item.send(side, flags)
        if stray:
            item.send("client", "A", wait=2000)
        items.append(item)

    script.phase = 1
    script.add(0, udp_frame("10.7.0.1", "8.8.8.8", 31999, 53))

    script.phase = 2
    for item in items:
        if item.server != ("10.12.0.5", 5005):
            item.send("client", "A")
            item.send("server", "A")
    script.write(out, "nat_fin_outside_first")


def half_close_case(out):
    """Half-closed connections: the client of a source-translated connection, the outside
    client of the published service and the client of an untranslated connection send their
    FIN, then the server sends more data that the client acknowledges, and closes. The server
    of another source-translated connection closes first while its client goes on sending. The
    server of a last one resets the half-closed connection, and its client's next ACK finds no
    entry."""
    rng = random.Random(47)
    script = Script()
    fill = [script.add(0, frame) for frame in background(rng, 40, 33000)]
    sessions = [
        (("10.13.0.1", 44001), ("203.0.113.91", 6001), True, "client"),
        (("198.18.10.10", 44002), SERVICE, False, "client"),
        (("10.13.0.3", 44003), ("10.14.0.3", 6003), False, "client"),
        (("10.13.0.4", 44004), ("203.0.113.94", 6004), True, "server"),
    ]
    for number, (client, server, translated, closer) in enumerate(sessions):
        item = Session(script, 1 + number, client, server, translated, fill[10 * number])
        item.open(2)
        other = "server" if closer == "client" else "client"
        item.send(closer, "FA")
        for segment in range(4):
            item.send(other, "PA", payload=200 + 100 * segment)
            item.send(closer, "A")
        item.send(other, "FA")
        item.send(closer, "A")

    item = Session(script, 1 + len(sessions), ("10.13.0.5", 44005), ("203.0.113.95", 6005), True, fill[35])
    item.open(2)
    item.send("client", "FA")
    item.send("server", "PA", payload=120)
    item.send("client", "A")
    item.send("server", "R")
    item.send("client", "A")
    script.write(out, "nat_half_close")


def simultaneous_close_case(out):
    """A source-translated connection and one to the published service close with FINs that
    cross: each side sends its FIN before the other's has left the block, and then its ACK of
    the other's FIN. The client then opens the same tuple again before the entries age out,
    sends data both ways and closes once more."""
    script = Script()
    sessions = [
        (("10.15.0.1", 45001), ("203.0.113.101", 7001), True),
        (("198.18.11.11", 45002), SERVICE, False),
    ]
    for number, (client, server, translated) in enumerate(sessions):
        item = Session(script, 1 + number, client, server, translated)
        item.open(2)
        before = item.last
        client_fin = item.send("client", "FA")
        server_fin = item.send("server", "FA", after=before)
        item.send("client", "A", after=server_fin)
        item.send("server", "A", after=client_fin)
        item.send("client", "S", wait=500)
        item.send("server", "SA")
        item.send("client", "A")
        item.send("client", "PA", payload=80)
        item.send("server", "PA", payload=300)
        item.send("client", "FA")
        item.send("server", "FA")
        item.send("client", "A")
    script.write(out, "nat_simultaneous_close")


def simultaneous_close_plain_case(out):
    """Untranslated connections between inside hosts whose FINs cross, so that both sides send
    a last ACK: the client's first, the server's first, and both at once. A fourth connection
    closes the ordinary way, leaves its entry closing, and is opened again by its client's SYN
    and ended by an RST."""
    rng = random.Random(53)
    script = Script()
    fill = [script.add(0, frame) for frame in background(rng, 30, 34000)]
    orders = ["client", "server", "both"]
    for number, order in enumerate(orders):
        client = (f"10.16.0.{1 + number}", 46001 + number)
        server = (f"10.17.0.{1 + number}", 8001 + number)
        item = Session(script, 1 + number, client, server, False, fill[8 * number])
        item.open(2)
        before = item.last
        client_fin = item.send("client", "FA")
        server_fin = item.send("server", "FA", after=before)
        if order == "client":
            item.send("client", "A", after=server_fin)
            item.send("server", "A", after=item.last)
        elif order == "server":
            item.send("server", "A", after=client_fin)
            item.send("client", "A", after=item.last)
        else:
            item.send("client", "A", after=server_fin)
            item.send("server", "A", after=client_fin)

    item = Session(script, 1 + len(orders), ("10.16.0.9", 46009), ("10.17.0.9", 8009), False, fill[28])
    item.open(2)
    item.send("client", "FA")
    item.send("server", "FA")
    item.send("client", "A")
    item.send("client", "S", wait=500)
    item.send("server", "SA")
    item.send("client", "A")
    item.send("server", "PA", payload=90)
    item.send("client", "RA")
    script.write(out, "nat_simultaneous_close_plain")


def reuse_case(out):
    """One bucket: a translated connection ends by RST, and the next one takes its slot, so
    it is given the same translated tuple towards the same server."""
    script = Script()
    server = ("203.0.113.20", 443)
    first = Session(script, 1, ("10.5.5.5", 41000), server, True)
    first.open(2)
    first.send("client", "RA")
    close = first.last

    # Wait for the deletes to complete, because an insert reuses only a slot whose delete has
    # completed
    second = Session(script, 1, ("10.6.6.6", 42000), server, True, close)
    second.send("client", "S", wait=3000)
    second.send("server", "SA")
    second.send("client", "A")
    second.send("server", "PA", payload=64)
    second.send("client", "FA")
    second.send("server", "FA")
    script.write(out, "nat_reuse")


def recovery_case(out, name, seed, sessions_count):
    """Source-translated connections opened while engines fail, with background frames."""
    rng = random.Random(seed)
    script = Script()
    fill = [script.add(0, frame) for frame in background(rng, 300, 31000)]
    for number in range(sessions_count):
        client = (f"10.8.{number}.{20 + number}", 22000 + number)
        server = (f"203.0.113.{100 + number}", 1100 + number)
        item = Session(script, 1 + number, client, server, True, fill[8 * number])
        item.open(2)
        item.send("client", "RA" if number % 2 else "FA")
        item.send("server", "A")
    script.write(out, name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output folder")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print(f"writing translated-flow traffic to {args.out}")
    sessions_case(args.out)
    full_bucket_case(args.out)
    full_bucket_min_case(args.out)
    poisoned_reply_case(args.out)
    fin_outside_first_case(args.out)
    half_close_case(args.out)
    simultaneous_close_case(args.out)
    simultaneous_close_plain_case(args.out)
    reuse_case(args.out)
    recovery_case(args.out, "nat_watchdog", 41, 12)
    recovery_case(args.out, "nat_parity", 42, 24)
    return 0


if __name__ == "__main__":
    sys.exit(main())
