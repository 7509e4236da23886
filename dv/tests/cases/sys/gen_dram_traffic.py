#!/usr/bin/env python3
"""Frame pool for the DRAM slave cases of the system test.

The flows continue the numbering of the recovery pools, so that a case can take them
together with those pools and still find enough flows in one cache set.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_recovery_traffic import FLOWS, MATES, syn_ack_pool, write_pcap  # noqa: E402

FIRST = FLOWS + MATES
COUNT = 16384


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="output directory")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print("DRAM slave frame pool:")
    write_pcap(os.path.join(args.out, "dram_pool.pcap"), syn_ack_pool(FIRST, COUNT))
    return 0


if __name__ == "__main__":
    sys.exit(main())
