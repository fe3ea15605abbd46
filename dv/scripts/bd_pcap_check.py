#!/usr/bin/env python3
"""Dissect a client RX capture with tshark and check the frame count."""

import argparse
import subprocess
import sys
import zlib


def read_pcap(path):
    frames = []
    with open(path, "rb") as f:
        data = f.read()
    offset = 24
    while offset + 16 <= len(data):
        length = int.from_bytes(data[offset + 8 : offset + 12], "little")
        frames.append(data[offset + 16 : offset + 16 + length])
        offset += 16 + length
    return frames


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pcap")
    parser.add_argument("--frames", type=int, help="expected number of frames")
    args = parser.parse_args()

    # Count and dissect with tshark, FCS included
    prefs = ["-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE"]
    total = subprocess.run(["tshark", "-n", "-r", args.pcap] + prefs + ["-T", "fields", "-e", "frame.number"],
                           capture_output=True, text=True)
    if total.returncode:
        print("pcap check: tshark failed: %s" % total.stderr.strip())
        return 1
    count = len(total.stdout.split())
    bad = subprocess.run(["tshark", "-n", "-r", args.pcap] + prefs +
                         ["-Y", "_ws.malformed || eth.fcs.status == 0 || _ws.expert.severity >= error",
                          "-T", "fields", "-e", "frame.number"], capture_output=True, text=True)
    flagged = len(bad.stdout.split())

    # Cross-check the FCS with zlib
    crc_bad = sum(1 for f in read_pcap(args.pcap)
                  if len(f) < 4 or zlib.crc32(f[:-4]) != int.from_bytes(f[-4:], "little"))

    print("pcap check: %s: %d frames, %d flagged by tshark, %d bad FCS by zlib" % (args.pcap, count, flagged, crc_bad))
    ok = flagged == 0 and crc_bad == 0 and (args.frames is None or count == args.frames)
    if args.frames is not None and count != args.frames:
        print("pcap check: expected %d frames" % args.frames)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
