#!/usr/bin/env python3
"""Reed-Solomon reference server for the codeword observers."""

import argparse
import concurrent.futures
import os
import socket
import struct
import sys
import threading

import numpy as np
from reedsolo import RSCodec, ReedSolomonError

N = 544
K = 514
NSYM = 30
HEADER = struct.Struct("<4sIIII")
RECORD_BYTES = HEADER.size + 2 * N + 2 * K

codec = None
gf_exp = None
gf_log = None
syn_exponents = None
parity_log = None
parity_zero = None


def setup_worker():
    global codec, gf_exp, gf_log, syn_exponents, parity_log, parity_zero
    codec = RSCodec(nsym=NSYM, nsize=N, c_exp=10, prim=0x46F, generator=2, fcr=1)

    # Build log tables for the syndrome screen
    gf_exp = np.zeros(2046, dtype=np.int64)
    gf_log = np.zeros(1024, dtype=np.int64)
    x = 1
    for i in range(1023):
        gf_exp[i] = gf_exp[i + 1023] = x
        gf_log[x] = i
        x <<= 1
        if x & 0x400:
            x ^= 0x46F
    powers = np.arange(N - 1, -1, -1, dtype=np.int64)
    syn_exponents = np.outer(np.arange(1, NSYM + 1, dtype=np.int64), powers) % 1023

    # Parity of each data symbol alone, x^(NSYM + K - 1 - i) mod g, from reedsolo's generator
    generator = [int(c) for c in codec.gen[NSYM]][1:]
    rows = np.zeros((K, NSYM), dtype=np.int64)
    remainder = list(generator)
    for i in range(K - 1, -1, -1):
        rows[i] = remainder
        top = remainder[0]
        remainder = remainder[1:] + [0]
        if top:
            remainder = [r ^ gf_mul(top, g) for r, g in zip(remainder, generator)]
    parity_zero = rows == 0
    parity_log = gf_log[rows]

    # Refuse to run unless the table encodes as reedsolo does
    probe = [(i * 389 + 17) % 1024 for i in range(K)]
    if list(encode(probe)) != list(codec.encode(probe)):
        raise SystemExit("rs server: parity table differs from reedsolo")


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return int(gf_exp[gf_log[a] + gf_log[b]])


def encode(data):
    d = np.asarray(data, dtype=np.int64)
    nonzero = d != 0
    terms = gf_exp[(parity_log[nonzero] + gf_log[d[nonzero]][:, None]) % 1023]
    terms[parity_zero[nonzero]] = 0
    return np.concatenate([d, np.bitwise_xor.reduce(terms, axis=0)])


def syndromes_zero(received):
    r = np.asarray(received, dtype=np.int64)
    nonzero = r != 0
    if not nonzero.any():
        return True
    terms = gf_exp[(syn_exponents[:, nonzero] + gf_log[r[nonzero]]) % 1023]
    return not np.bitwise_xor.reduce(terms, axis=1).any()


def as_bits(symbols):
    value = 0
    for s in reversed(symbols):
        value = (value << 10) | s
    return value


def beat_shift(dut_bits, rx_bits, first_bit):
    """Find a whole-beat shift under which the delivered beats equal the received ones."""
    beat = 1028
    first = first_bit // beat
    for shift in (1, -1, 2, -2, 3, -3):
        span = 5 - abs(shift)
        lo = max(first, -shift, 0)
        hi = min(5, 5 - shift)
        if hi - lo < 1 or span < 1:
            continue
        mask = ((1 << (beat * hi)) - 1) ^ ((1 << (beat * lo)) - 1)
        moved = rx_bits >> (beat * shift) if shift > 0 else rx_bits << (beat * -shift)
        if dut_bits & mask == moved & mask:
            return ", beat b equal to received beat b%+d over beats %d to %d" % (shift, lo, hi - 1)
    return ""


def check(record):
    tag, observer, seq, flags, first_bit = HEADER.unpack_from(record, 0)
    received = list(struct.unpack_from("<%dH" % N, record, HEADER.size))
    decoded = list(struct.unpack_from("<%dH" % K, record, HEADER.size + 2 * N))
    poisoned = bool(flags & 1)
    bypass = bool(flags & 2)
    cycle = flags >> 4

    # A correction is right when re-encoding it lands within 15 symbols of what was received,
    # because no other codeword lies that close. The encode uses a parity table built from
    # reedsolo's generator, which costs far less than reedsolo's own encode.
    if not poisoned and not bypass and first_bit == 0:
        if np.count_nonzero(encode(decoded) != np.asarray(received)) <= NSYM // 2:
            return None

    mask = ((1 << (10 * K)) - 1) ^ ((1 << first_bit) - 1)
    dut_bits = as_bits(decoded) & mask
    label = "observer %d codeword %d (decoder cycle %d)" % (observer, seq, cycle)

    # Bypass passes data through and flags any nonzero syndrome
    if bypass:
        bad = not syndromes_zero(received)
        if bad != poisoned:
            return "%s bypass verdict %d, expected %d" % (label, poisoned, bad)
        if dut_bits != as_bits(received[:K]) & mask:
            first = first_bit // 10
            wrong = [i for i in range(first, K) if decoded[i] != received[i]]
            beats = sorted(set(10 * i // 1028 for i in wrong))
            zeros = sum(1 for i in wrong if decoded[i] == 0)
            return "%s bypass data differs from received in %d symbols (%d to %d, beats %s, %d decoded as zero%s)" % (
                label, len(wrong), wrong[0], wrong[-1], beats, zeros, beat_shift(dut_bits, as_bits(received[:K]),
                                                                                  first_bit))
        return None

    # Decode with reedsolo unless the syndromes are all zero
    if syndromes_zero(received):
        expected, count = received[:K], 0
    else:
        try:
            result = codec.decode(received)
            expected, count = list(result[0]), len(result[2])
        except ReedSolomonError:
            expected, count = None, -1

    if expected is None:
        if not poisoned:
            return "%s uncorrectable but not poisoned" % label
        return None
    if poisoned:
        return "%s poisoned but correctable with %d errors" % (label, count)
    if dut_bits != as_bits(expected) & mask:
        wrong = sum(1 for a, b in zip(decoded, expected) if a != b)
        return "%s corrected data wrong in %d symbols (%d errors)" % (label, wrong, count)
    return None


class Session(threading.Thread):
    def __init__(self, conn, pool):
        super().__init__(daemon=True)
        self.conn = conn
        self.pool = pool
        self.lock = threading.Lock()
        self.checked = 0
        self.mismatches = 0

    def report(self, future):
        reason = future.result()
        with self.lock:
            self.checked += 1
            if reason:
                self.mismatches += 1
                if self.mismatches <= 50:
                    self.conn.sendall(("MISMATCH %s\n" % reason).encode())

    def run(self):
        stream = self.conn.makefile("rb")
        pending = []
        while True:
            record = stream.read(RECORD_BYTES)
            if len(record) < RECORD_BYTES:
                break
            if record[:4] == b"DONE":
                break
            future = self.pool.submit(check, record)
            future.add_done_callback(self.report)
            pending.append(future)
        concurrent.futures.wait(pending)
        with self.lock:
            try:
                self.conn.sendall(("DONE %d %d\n" % (self.checked, self.mismatches)).encode())
            except OSError:
                pass
        print("rs server: session closed, %d checked, %d mismatches" % (self.checked, self.mismatches), flush=True)
        self.conn.close()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--port-file", required=True)
    parser.add_argument("--workers", type=int, default=max(2, (os.cpu_count() or 4) - 2))
    args = parser.parse_args()

    pool = concurrent.futures.ProcessPoolExecutor(max_workers=args.workers, initializer=setup_worker)
    server = socket.socket(socket.AF_INET, socket.SOCK_STREAM)
    server.setsockopt(socket.SOL_SOCKET, socket.SO_REUSEADDR, 1)
    server.bind(("127.0.0.1", 0))
    server.listen(16)

    # Publish the port once listening
    port = server.getsockname()[1]
    with open(args.port_file + ".tmp", "w") as f:
        f.write("%d\n" % port)
    os.replace(args.port_file + ".tmp", args.port_file)
    print("rs server: listening on 127.0.0.1:%d with %d workers" % (port, args.workers), flush=True)

    while True:
        conn, _ = server.accept()
        Session(conn, pool).start()


if __name__ == "__main__":
    sys.exit(main())
