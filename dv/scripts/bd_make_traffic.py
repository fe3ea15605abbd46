#!/usr/bin/env python3
"""Build the client traffic pcap files for the top-level tests."""

import argparse
import os
import random

from scapy.all import IP, UDP, Ether, Raw, wrpcap

HEADERS = 14 + 20 + 8


def frame(rng, size, index):
    # Size counts the client bytes, without FCS
    payload = bytes(rng.getrandbits(8) for _ in range(size - HEADERS))
    return (
        Ether(src="02:00:00:00:00:%02x" % (index % 256), dst="02:00:00:00:01:%02x" % (index % 251))
        / IP(src="10.0.%d.%d" % (index // 256 % 256, index % 256), dst="10.1.0.1", id=index & 0xFFFF)
        / UDP(sport=9, dport=9)
        / Raw(payload)
    )


def write(path, sizes, seed):
    rng = random.Random(seed)
    frames = [frame(rng, size, i) for i, size in enumerate(sizes)]
    for f, size in zip(frames, sizes):
        assert len(f) == size
    wrpcap(path, frames)
    print("wrote %s: %d frames, %d bytes" % (path, len(frames), sum(sizes)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests", "cases"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # Minimum, maximum and mixed sizes
    write(os.path.join(args.out, "min64.pcap"), [60] * 512, 1)
    write(os.path.join(args.out, "jumbo.pcap"), [9212] * 8, 2)
    rng = random.Random(3)
    mixed = [rng.choice([60, 61, 67, 100, 127, 128, 250, 500, 1000, 1514, 4000, 9212]) for _ in range(96)]
    mixed += [rng.randint(60, 9212) for _ in range(32)]
    write(os.path.join(args.out, "mixed.pcap"), mixed, 4)


if __name__ == "__main__":
    main()
