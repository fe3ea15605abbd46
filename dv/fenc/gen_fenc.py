#!/usr/bin/env python3
"""Write random encoder stimulus and reedsolo reference codewords as hex files."""
import argparse
import os
import random

from reedsolo import RSCodec

CW_SYMS = 544
MSG_SYMS = 514
BEAT_W = 1028
BEATS = 5


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--codewords", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    rs = RSCodec(nsym=30, nsize=CW_SYMS, c_exp=10, prim=0x46F, generator=2, fcr=1)
    os.makedirs(args.out, exist_ok=True)

    beats, side, codewords, markers = [], [], [], []
    for cw in range(args.codewords):
        msg = [rng.randrange(1024) for _ in range(MSG_SYMS)]
        if cw % 7 == 3:
            msg = [0] * MSG_SYMS if cw % 2 else [1023] * MSG_SYMS
        word = list(rs.encode(msg))
        assert word[:MSG_SYMS] == msg and len(word) == CW_SYMS
        codewords.append(word)

        # Message bit i is bit (i mod 10) of symbol i/10
        bits = 0
        for sym_index, sym in enumerate(msg):
            bits |= sym << (10 * sym_index)
        marker = 1 if cw % 4 == 1 else 0
        markers.append(marker)
        for beat in range(BEATS):
            beats.append((bits >> (BEAT_W * beat)) & ((1 << BEAT_W) - 1))
            mark = 0
            for block in range(4):
                if rng.random() < 0.35:
                    mark |= 1 << block
            side.append(((marker if beat == 0 else 0) << 4) | mark)

    with open(os.path.join(args.out, "beats.hex"), "w") as f:
        f.writelines("%0257x\n" % b for b in beats)
    with open(os.path.join(args.out, "beat_side.hex"), "w") as f:
        f.writelines("%02x\n" % s for s in side)
    with open(os.path.join(args.out, "codewords.hex"), "w") as f:
        for word in codewords:
            f.writelines("%03x\n" % s for s in word)
    with open(os.path.join(args.out, "markers.hex"), "w") as f:
        f.writelines("%x\n" % m for m in markers)
    print("gen_fenc: %d codewords, %d beats written to %s" % (args.codewords, len(beats), args.out))


if __name__ == "__main__":
    main()
