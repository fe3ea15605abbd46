#!/usr/bin/env python3
"""Key-equation solver test vectors built from error patterns."""
import argparse
import random
import sys

CW_SYMS = 544
MSG_SYMS = 514
NSYM = 30
T = 15
LANES = 8
POLY = 0x46F
ORDER = 1023

# Category codes shared with the testbench
DIRECTED, RANDOM, OVER, BURST, PARITY, LANE, NOISE = range(7)
NAMES = ["directed", "random", "over", "burst", "parity", "lane", "noise"]

EXP = [0] * (2 * ORDER)
LOG = [0] * 1024


def build_tables():
    value = 1
    for power in range(ORDER):
        EXP[power] = value
        LOG[value] = power
        value <<= 1
        if value & 0x400:
            value ^= POLY
    for power in range(ORDER, 2 * ORDER):
        EXP[power] = EXP[power - ORDER]


def mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def inv(a):
    return EXP[(ORDER - LOG[a]) % ORDER]


def alpha(power):
    return EXP[power % ORDER]


def poly_mul(a, b):
    out = [0] * (len(a) + len(b) - 1)
    for i, x in enumerate(a):
        for j, y in enumerate(b):
            out[i + j] ^= mul(x, y)
    return out


def poly_eval(poly, x):
    acc = 0
    for coef in reversed(poly):
        acc = mul(acc, x) ^ coef
    return acc


def syndromes(errors):
    """S_j = sum e_s alpha^(j (543 - s)), j = 1..30."""
    syn = [0] * NSYM
    for pos, value in errors.items():
        power = CW_SYMS - 1 - pos
        log = LOG[value]
        for j in range(1, NSYM + 1):
            syn[j - 1] ^= EXP[(log + j * power) % ORDER]
    return syn


def locator(errors):
    lam = [1]
    for pos in errors:
        lam = poly_mul(lam, [1, alpha(CW_SYMS - 1 - pos)])
    return lam


def evaluator(syn, lam):
    """S(x) Lambda(x) mod x^30."""
    full = [0] * NSYM
    for i, coef in enumerate(lam):
        if coef == 0:
            continue
        log = LOG[coef]
        for j in range(NSYM - i):
            if syn[j]:
                full[i + j] ^= EXP[log + LOG[syn[j]]]
    return full


def forney(lam, omega, pos):
    """Error value at a position from a locator normalised to Lambda_0 = 1."""
    x_inv = alpha(-(CW_SYMS - 1 - pos))
    deriv = [lam[i] if i % 2 == 1 else 0 for i in range(1, len(lam))]
    return mul(poly_eval(omega, x_inv), inv(poly_eval(deriv, x_inv)))


def random_values(rng, positions):
    return {pos: rng.randint(1, ORDER) for pos in positions}


def pattern(rng, category, count):
    if category == RANDOM or category == OVER:
        positions = rng.sample(range(CW_SYMS), count)
    elif category == BURST:
        start = rng.randint(0, CW_SYMS - count)
        positions = list(range(start, start + count))
    elif category == PARITY:
        positions = rng.sample(range(MSG_SYMS, CW_SYMS), count)
    elif category == LANE:
        lane = rng.randrange(LANES)
        positions = rng.sample(range(lane, CW_SYMS, LANES), count)
    else:
        raise ValueError(category)
    return random_values(rng, positions)


def directed(rng):
    cases = [{}]
    for pos in (0, 1, MSG_SYMS - 1, MSG_SYMS, CW_SYMS - 1):
        cases.append({pos: rng.randint(1, ORDER)})
    cases.append({pos: 1 for pos in range(CW_SYMS - T, CW_SYMS)})
    cases.append(random_values(rng, range(MSG_SYMS, MSG_SYMS + T)))
    cases.append(random_values(rng, range(CW_SYMS - T, CW_SYMS)))
    cases.append(random_values(rng, range(T)))
    cases.append(random_values(rng, range(MSG_SYMS - 7, MSG_SYMS + 8)))
    for lane in range(LANES):
        cases.append(random_values(rng, range(lane, lane + LANES * T, LANES)))
        cases.append(random_values(rng, range(CW_SYMS - LANES + lane - LANES * (T - 1), CW_SYMS, LANES)))
    cases.append({pos: ORDER for pos in range(0, 2 * T, 2)})
    return cases


def build(rng, scale):
    plan = []
    for errors in directed(rng):
        plan.append((DIRECTED, errors))
    for _ in range(9000 * scale // 10):
        plan.append((RANDOM, pattern(rng, RANDOM, rng.randint(0, T))))
    for _ in range(800 * scale // 10):
        plan.append((RANDOM, pattern(rng, RANDOM, T)))
    for _ in range(3000 * scale // 10):
        plan.append((OVER, pattern(rng, OVER, rng.randint(T + 1, 20))))
    for _ in range(1000 * scale // 10):
        plan.append((BURST, pattern(rng, BURST, rng.randint(1, T))))
    for _ in range(400 * scale // 10):
        plan.append((BURST, pattern(rng, BURST, rng.randint(T + 1, 20))))
    for _ in range(1000 * scale // 10):
        plan.append((PARITY, pattern(rng, PARITY, rng.randint(1, T))))
    for _ in range(300 * scale // 10):
        plan.append((PARITY, pattern(rng, PARITY, rng.randint(T + 1, 20))))
    for _ in range(600 * scale // 10):
        plan.append((LANE, pattern(rng, LANE, rng.randint(1, T))))
    for _ in range(200 * scale // 10):
        plan.append((LANE, pattern(rng, LANE, rng.randint(T + 1, 20))))
    for _ in range(300 * scale // 10):
        plan.append((NOISE, None))
    # Keep the directed cases first and shuffle the rest
    head = [entry for entry in plan if entry[0] == DIRECTED]
    tail = [entry for entry in plan if entry[0] != DIRECTED]
    rng.shuffle(tail)
    return head + tail


def check_with_reedsolo(rng, plan, count):
    """Compare the direct syndromes with those of real codewords built by reedsolo."""
    try:
        import reedsolo
    except ImportError:
        sys.exit("fkes_vectors: reedsolo is required for the syndrome cross-check")
    codec = reedsolo.RSCodec(nsym=NSYM, nsize=CW_SYMS, c_exp=10, prim=POLY, generator=2, fcr=1)
    checked = 0
    for category, errors in plan:
        if errors is None:
            continue
        message = [rng.randrange(1024) for _ in range(MSG_SYMS)]
        received = list(codec.encode(message))
        for pos, value in errors.items():
            received[pos] ^= value
        expected = reedsolo.rs_calc_syndromes(received, NSYM, fcr=1, generator=2)[1:]
        if list(expected) != syndromes(errors):
            sys.exit(f"fkes_vectors: syndrome mismatch against reedsolo ({NAMES[category]})")
        checked += 1
        if checked == count:
            break
    return checked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=int, default=10, help="tenths of the default vector count")
    parser.add_argument("--reedsolo", type=int, default=100, help="patterns cross-checked with reedsolo")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build_tables()
    rng = random.Random(args.seed)
    plan = build(rng, args.scale)
    checked = check_with_reedsolo(rng, plan, args.reedsolo)
    print(f"fkes_vectors: {checked} syndrome sets agree with reedsolo", flush=True)

    tally = [0] * len(NAMES)
    with open(args.out, "w") as out:
        for category, errors in plan:
            if errors is None:
                syn = [rng.randrange(1024) for _ in range(NSYM)]
                count = 31
            else:
                syn = syndromes(errors)
                count = len(errors)
            lam = [0] * (T + 1)
            omega = [0] * T
            if count <= T:
                lam = locator(errors)
                full = evaluator(syn, lam)
                # Self-check the reference before it is used
                assert all(coef == 0 for coef in full[T:]), "Omega above x^14"
                for pos, value in errors.items():
                    assert forney(lam, full, pos) == value, "Forney value"
                lam = lam + [0] * (T + 1 - len(lam))
                omega = full[:T]
            fields = [str(category), str(count)] + [f"{v:03x}" for v in syn + lam + omega]
            out.write(" ".join(fields) + "\n")
            tally[category] += 1
    summary = ", ".join(f"{NAMES[c]} {n}" for c, n in enumerate(tally))
    print(f"fkes_vectors: wrote {len(plan)} vectors ({summary}) to {args.out}", flush=True)


if __name__ == "__main__":
    main()
