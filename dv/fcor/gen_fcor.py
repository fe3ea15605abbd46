#!/usr/bin/env python3
"""Codeword stream generator and reference decoder for the fcor testbench."""
import argparse
import random
import sys

import reedsolo

CW = 544
MSG = 514
NSYM = 30
T = 15
POLY = 0x46F
LANES = 8
BEAT_W = 1028
BEATS = 5
MK_FIXED = 0xA5F03C96E14B7D28
MK_FIXED2 = 0x5A0FC369
MASK_FIRST = 96
LINE_MASK = 0x2D5

# Field tables
EXP = [0] * 2046
LOG = [0] * 1024
x = 1
for i in range(1023):
    EXP[i] = x
    LOG[x] = i
    x <<= 1
    if x & 0x400:
        x ^= POLY
for i in range(1023, 2046):
    EXP[i] = EXP[i - 1023]


def mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def inv(a):
    return EXP[(1023 - LOG[a]) % 1023]


def apow(e):
    return EXP[e % 1023]


def peval(poly, y):
    """Evaluate a polynomial given lowest coefficient first."""
    acc = 0
    for c in reversed(poly):
        acc = mul(acc, y) ^ c
    return acc


def syndromes(r):
    out = []
    for j in range(1, NSYM + 1):
        y = apow(j)
        acc = 0
        for s in range(CW):
            acc = mul(acc, y) ^ r[s]
        out.append(acc)
    return out


def berlekamp_massey(synd):
    c = [1] + [0] * NSYM
    b = [1] + [0] * NSYM
    length = 0
    m = 1
    bb = 1
    for n in range(NSYM):
        d = synd[n]
        for i in range(1, length + 1):
            d ^= mul(c[i], synd[n - i])
        if d == 0:
            m += 1
            continue
        coef = mul(d, inv(bb))
        tmp = c[:]
        for i in range(NSYM + 1 - m):
            c[i + m] ^= mul(coef, b[i])
        if 2 * length <= n:
            length = n + 1 - length
            b = tmp
            bb = d
            m = 1
        else:
            m += 1
    return c, length


def decode(r):
    """Reference decode: returns dict with key-equation values and verdict."""
    synd = syndromes(r)
    nz = any(synd)
    lam, length = berlekamp_massey(synd)
    deg = max([i for i, v in enumerate(lam) if v] or [0])
    fail = length > T or deg != length
    omega = [0] * NSYM
    for i in range(NSYM):
        for j in range(i + 1):
            omega[i] ^= mul(synd[j], lam[i - j])
    res = {"synd": synd, "nz": nz, "lam": lam[:T + 1], "omega": omega[:T], "deg": deg & 0x1F, "fail": fail}
    errs = {}
    if not fail:
        deriv = [lam[i] if i % 2 == 1 else 0 for i in range(1, len(lam))]
        for s in range(CW):
            y = apow(s - (CW - 1))
            if peval(lam, y) == 0:
                den = peval(deriv, y)
                errs[s] = mul(peval(omega, y), inv(den)) if den else 0
    uncorr = fail or len(errs) != deg
    res["uncorr"] = uncorr
    res["errs"] = {} if uncorr else errs
    return res


def marker_syms(rng, bad_lane):
    """Symbols 0..102 of a marker beat (beat bits 960..1027 are zero)."""
    syms = [0] * 103
    for lane in range(LANES):
        bip = rng.randrange(256)
        lane_no = lane
        fixed = MK_FIXED
        if lane == bad_lane[0]:
            if bad_lane[1] == "lane":
                lane_no = (lane + 1) % LANES
            else:
                flips = rng.sample(range(64), bad_lane[2])
                for f in flips:
                    fixed ^= 1 << f
        mk = fixed | (lane_no << 64) | ((~lane_no & 0xF) << 68) | (bip << 72)
        mk |= ((~bip & 0xFF) << 80) | (MK_FIXED2 << 88)
        for t in range(120):
            s = 8 * (t // 10) + lane
            syms[s] |= ((mk >> t) & 1) << (t % 10)
    return syms


def marker_good(syms):
    good = 0
    for lane in range(LANES):
        mk = 0
        for t in range(72):
            s = 8 * (t // 10) + lane
            mk |= ((syms[s] >> (t % 10)) & 1) << t
        diff = bin((mk & ((1 << 64) - 1)) ^ MK_FIXED).count("1")
        if diff <= 4 and ((mk >> 64) & 0xF) == lane and ((mk >> 68) & 0xF) == (~lane & 0xF):
            good |= 1 << lane
    return good


def beats_of(syms):
    val = 0
    for s in range(MSG):
        val |= syms[s] << (10 * s)
    return [(val >> (BEAT_W * b)) & ((1 << BEAT_W) - 1) for b in range(BEATS)]


def pack(values, width):
    out = 0
    for i, v in enumerate(values):
        out |= v << (width * i)
    return out


def pick_errors(rng, kind):
    if kind == "none":
        return []
    if kind.startswith("count"):
        return rng.sample(range(CW), int(kind[5:]))
    if kind == "rand":
        return rng.sample(range(CW), rng.randint(1, T))
    if kind == "max":
        return rng.sample(range(CW), T)
    if kind == "burst":
        n = rng.randint(2, T)
        s0 = rng.randrange(CW - n + 1)
        return list(range(s0, s0 + n))
    if kind == "parity":
        return rng.sample(range(MSG, CW), T)
    if kind == "lane":
        lane = rng.randrange(LANES)
        return rng.sample(range(lane, CW, LANES), T)
    if kind == "over":
        return rng.sample(range(CW), rng.randint(T + 1, 40))
    if kind == "edges":
        head = rng.sample(range(0, 8), rng.randint(1, 7))
        tail = rng.sample(range(CW - 8, CW), rng.randint(1, 7))
        return head + tail
    raise ValueError(kind)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--count", type=int, default=300)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--mk-period", type=int, default=8)
    ap.add_argument("--profile", default="mix", choices=["mix", "alarm", "relock", "tail", "stamp"])
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    rng = random.Random(args.seed)
    rsc = reedsolo.RSCodec(nsym=NSYM, nsize=CW, c_exp=10, prim=POLY, generator=2, fcr=1)

    kinds = ["none", "rand", "rand", "max", "burst", "parity", "lane", "over", "edges", "stuck"]
    stats = {}
    by_count = {}
    disagree = 0
    with open(args.out, "w") as f:
        for j in range(args.count):
            marker = j % args.mk_period == 0
            if args.profile == "alarm":
                third = args.count // 3
                kind = "max" if j < third else ("rand" if j < 2 * third else "none")
            elif args.profile == "relock":
                kind = "none" if j < 4 else f"count{1 + (j - 4) % T}"
            elif args.profile == "tail":
                kind = "tail" if marker and j % (2 * args.mk_period) == args.mk_period else "none"
            elif args.profile == "stamp":
                # Keep the raw markers clean, so the lanes lock on the first ones
                kind = "none" if marker else rng.choice(["none", "rand", "max", "burst", "lane", "edges"])
            elif j < 4:
                kind = "none"
            elif j < 4 + T + 1:
                kind = f"count{j - 4}"
            elif j < 4 + T + 1 + len(kinds):
                kind = kinds[j - 4 - T - 1]
            else:
                kind = kinds[rng.randrange(len(kinds))]
            msg = [rng.randrange(1024) for _ in range(MSG)]
            if marker:
                bad = (-1, "", 0)
                roll = rng.random() if args.profile != "stamp" else 1.0
                if roll < 0.2:
                    bad = (rng.randrange(LANES), "lane", 0)
                elif roll < 0.4:
                    bad = (rng.randrange(LANES), "fixed", rng.choice([4, 5]))
                head = marker_syms(rng, bad)
                msg[:102] = head[:102]
                msg[102] = (msg[102] & 0x300) | head[102]
            cw = list(rsc.encode(msg))
            assert cw[:MSG] == msg
            if kind == "stuck":
                level = rng.choice([0, 0x3FF])
                rx = [level ^ (LINE_MASK if s >= MASK_FIRST else 0) for s in range(CW)]
                kind = "stuck0" if level == 0 else "stuck1"
            elif kind == "tail":
                # Zero the line from one symbol on, as a partner stopped by a core reset does
                zero_from = 452 if stats.get("tail", 0) == 0 else rng.randrange(MASK_FIRST + 4, CW - T)
                rx = cw[:zero_from] + [LINE_MASK if s >= MASK_FIRST else 0 for s in range(zero_from, CW)]
            else:
                rx = cw[:]
                for s in pick_errors(rng, kind):
                    rx[s] ^= rng.randrange(1, 1024)
            nerr = sum(1 for a, b in zip(rx, cw) if a != b)
            res = decode(rx)
            try:
                rs_out = list(rsc.decode(rx)[1])
            except reedsolo.ReedSolomonError:
                rs_out = None
            fixed = rx[:]
            for s, e in res["errs"].items():
                fixed[s] ^= e
            if (rs_out is None) != res["uncorr"] or (rs_out is not None and rs_out != fixed):
                disagree += 1
            if nerr <= T:
                assert not res["uncorr"] and fixed == cw, f"codeword {j}: {nerr} errors not corrected"
            if kind.startswith("stuck") or kind == "tail":
                assert res["uncorr"], f"codeword {j}: stuck line decoded"
            scale = rng.randrange(1, 1024)
            lam = [mul(c, scale) for c in res["lam"]]
            omega = [mul(c, scale) for c in res["omega"]]
            lanes = [0] * LANES
            for s in res["errs"]:
                lanes[s % LANES] += 1
            out_syms = rx if res["uncorr"] else fixed
            mk_cor = marker_good(out_syms) if marker and not res["uncorr"] else 0
            mk_raw = marker_good(rx) if marker else 0
            stats[kind] = stats.get(kind, 0) + 1
            by_count[nerr] = by_count.get(nerr, 0) + 1
            fields = [
                j, int(marker), int(res["nz"]), int(res["fail"]), res["deg"],
                f"{pack(lam, 10):x}", f"{pack(omega, 10):x}",
                int(res["uncorr"]), len(res["errs"]), f"{pack(lanes, 5):x}",
                f"{mk_cor:x}", f"{mk_raw:x}", f"{pack(rx, 10):x}",
            ]
            fields += [f"{v:x}" for v in beats_of(out_syms)]
            fields += [f"{v:x}" for v in beats_of(rx)]
            fields.append(f"{pack(res['synd'], 10):x}")
            f.write(" ".join(str(v) for v in fields) + "\n")
            if (j + 1) % 100 == 0:
                print(f"gen_fcor: {j + 1} of {args.count} codewords", flush=True)
    print("gen_fcor: kinds " + ", ".join(f"{k} {v}" for k, v in sorted(stats.items())))
    print("gen_fcor: codewords by error count " +
          ", ".join(f"{n} {c}" for n, c in sorted(by_count.items())))
    print(f"gen_fcor: reference and reedsolo disagree on {disagree} codewords")
    if disagree:
        sys.exit(1)


if __name__ == "__main__":
    main()
