#!/usr/bin/env python3
"""Write a masked line stream with symbol errors and independently computed syndromes."""
import argparse
import os
import random

from reedsolo import RSCodec

CW_SYMS = 544
MSG_SYMS = 514
NSYN = 30
LINE_MASK = 0x2D5
MASK_FIRST = 96
PRIM = 0x46F


def gf_tables():
    exp, log = [0] * 2046, [0] * 1024
    x = 1
    for i in range(1023):
        exp[i] = exp[i + 1023] = x
        log[x] = i
        x <<= 1
        if x & 0x400:
            x ^= PRIM
    return exp, log


EXP, LOG = gf_tables()


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def syndromes(word):
    """S_j = r(alpha^j), symbol s is the coefficient of x^(543-s)."""
    out = []
    for j in range(1, NSYN + 1):
        acc = 0
        for s, sym in enumerate(word):
            acc ^= gf_mul(sym, EXP[(j * (CW_SYMS - 1 - s)) % 1023])
        out.append(acc)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--syms", type=int, default=100)
    parser.add_argument("--codewords", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    rs = RSCodec(nsym=30, nsize=CW_SYMS, c_exp=10, prim=PRIM, generator=2, fcr=1)
    os.makedirs(args.out, exist_ok=True)
    syms = args.syms

    # Leading partial codeword, whose start the unit never sees
    lead = 300
    idle_lines = 3
    stream, owner, markers, expect = [], [], [], []
    words = []
    for cw in range(args.codewords + 1):
        msg = [rng.randrange(1024) for _ in range(MSG_SYMS)]
        word = list(rs.encode(msg))
        assert len(word) == CW_SYMS
        assert all(v == 0 for v in syndromes(word)), "reference syndromes disagree with reedsolo"
        nerr = rng.randrange(21) if cw % 5 else 0
        positions = rng.sample(range(CW_SYMS), nerr)
        # Hit the codeword edges so shared lines carry errors of both codewords
        if cw % 3 == 1:
            positions = sorted(set(positions + [0, CW_SYMS - 1]))
        for pos in positions:
            word[pos] ^= rng.randrange(1, 1024)
        words.append(word)
        markers.append(1 if cw % 4 == 2 else 0)

    first = [None] + words
    for index, word in enumerate(first):
        if word is None:
            word = [rng.randrange(1024) for _ in range(CW_SYMS)]
        start = lead if index == 0 else 0
        for s in range(start, CW_SYMS):
            stream.append(word[s] ^ (LINE_MASK if s >= MASK_FIRST else 0))
            owner.append((index - 1, s))

    # Cut the stream into lines; the last codeword stays incomplete
    total = (len(stream) // syms) * syms
    end_sym = total - 1
    lines, clean, flags = [], [], []
    for _ in range(idle_lines):
        lines.append([rng.randrange(1024) for _ in range(syms)])
        clean.append([0] * syms)
        flags.append(syms << 10)
    synced = False
    syn_lines = {}
    for base in range(0, total, syms):
        line = stream[base:base + syms]
        start, off, marker = 0, 0, 0
        check_from = syms
        for k in range(syms):
            cw, s = owner[base + k]
            if s == 0:
                start, off, marker = 1, k, markers[cw]
                if not synced:
                    check_from = k
                synced = True
            if s == CW_SYMS - 1 and cw >= 0:
                syn_lines[cw] = len(lines)
        if synced and not start:
            check_from = 0
        if synced and start and check_from == syms:
            check_from = 0
        lines.append(line)
        clean.append([v ^ (LINE_MASK if owner[base + k][1] >= MASK_FIRST else 0) for k, v in enumerate(line)])
        flags.append((check_from << 10) | (marker << 9) | (off << 2) | (start << 1) | 1)

    for cw in range(len(words)):
        if cw in syn_lines:
            syn = syndromes(words[cw])
            value = 0
            for j, s in enumerate(syn):
                value |= s << (10 * j)
            nz = 1 if any(syn) else 0
            expect.append((value | (markers[cw] << 300) | (nz << 301), syn_lines[cw]))

    def pack(line):
        value = 0
        for k, v in enumerate(line):
            value |= v << (10 * k)
        return value

    width = (syms * 10 + 3) // 4
    with open(os.path.join(args.out, "lines.hex"), "w") as f:
        f.writelines("%0*x\n" % (width, pack(l)) for l in lines)
    with open(os.path.join(args.out, "clean.hex"), "w") as f:
        f.writelines("%0*x\n" % (width, pack(l)) for l in clean)
    with open(os.path.join(args.out, "flags.hex"), "w") as f:
        f.writelines("%05x\n" % v for v in flags)
    with open(os.path.join(args.out, "syn.hex"), "w") as f:
        f.writelines("%076x\n" % v for v, _ in expect)
    with open(os.path.join(args.out, "syn_line.hex"), "w") as f:
        f.writelines("%08x\n" % e for _, e in expect)
    with open(os.path.join(args.out, "counts.txt"), "w") as f:
        f.write("%d %d\n" % (len(lines), len(expect)))
    print("gen_fsyn: SYMS=%d, %d lines, %d codewords with syndromes, written to %s"
          % (syms, len(lines), len(expect), args.out))


if __name__ == "__main__":
    main()
