#!/usr/bin/env python3
"""Translated-flow traffic for the lock handoff stress cases of the system test."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_nat_traffic import SERVICE, Script, Session, background  # noqa: E402
from gen_sys_traffic import udp_frame  # noqa: E402

SESSIONS = 48
PUBLISHED = 8


def pair_replies_case(out, name, seed):
    """Translated sessions opened one every five background frames, so that their pairs stay
    within the four insert decisions that the dispatcher holds at a time. Each server frame is sent as soon as the frame before it on the other side has left the
    block, while the pair or unpair of that frame may still hold the reply key's lock. Each
    side then sends runs of three segments back to back, and the sessions end by a FIN from
    either side or an RST from either side, with a frame of the other side right behind it."""
    rng = random.Random(seed)
    script = Script()

    # The lead frame opens the case and has no step of its own
    script.frames.append(udp_frame("10.7.9.9", "8.8.8.8", 9, 53))
    fill = [script.add(0, frame) for frame in background(rng, 300, 36000)]

    sessions = []
    for number in range(SESSIONS):
        client = (f"10.21.{number}.{10 + number}", 24000 + number)
        server = (f"203.0.113.{150 + number % 40}", 2000 + number)
        sessions.append((Session(script, 1 + number, client, server, True, fill[5 * number]), number % 4))
    for number in range(PUBLISHED):
        client = (f"198.18.{20 + number}.7", 26000 + number)
        opener = fill[5 * (SESSIONS + number)]
        sessions.append((Session(script, 1 + SESSIONS + number, client, SERVICE, False, opener), number % 4))

    for session, ending in sessions:
        session.open(0)
        for run in range(2):
            for side in ("client", "server"):
                for segment in range(3):
                    session.send(side, "PA", payload=20 + 37 * segment + 11 * run)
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
    script.write(out, name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output folder")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print(f"writing lock stress traffic to {args.out}")
    pair_replies_case(args.out, "lock_pair_replies", 61)
    return 0


if __name__ == "__main__":
    sys.exit(main())
