#!/usr/bin/env python3
import argparse
import random
from pathlib import Path

import softfloatpy as sf

FLAG_INVALID = 1 << 4
FLAG_DIV_ZERO = 1 << 3
FLAG_OVERFLOW = 1 << 2
FLAG_UNDERFLOW = 1 << 1
FLAG_INEXACT = 1 << 0

SIGN = 0x80000000
INF = 0x7F800000
MAX_NORMAL = 0x7F7FFFFF
MIN_NORMAL = 0x00800000
MAX_SUBNORMAL = 0x007FFFFF
ONE = 0x3F800000
QNAN = 0x7FC00000
SNAN = 0x7F800001


# REFERENCE
def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def fma(a, b, c):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    result = int.from_bytes(sf.f32_mul_add(to_float(a), to_float(b), to_float(c)).to_bytes(), "big")
    raised = sf.get_exception_flags()
    flags = 0
    if raised & sf.ExceptionFlag.INVALID:
        flags |= FLAG_INVALID
    if raised & sf.ExceptionFlag.OVERFLOW:
        flags |= FLAG_OVERFLOW
    if raised & sf.ExceptionFlag.UNDERFLOW:
        flags |= FLAG_UNDERFLOW
    if raised & sf.ExceptionFlag.INEXACT:
        flags |= FLAG_INEXACT
    return result, flags


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


# OPERAND HELPERS
def pack(sign, exponent, fraction):
    return (sign << 31) | ((exponent & 0xFF) << 23) | (fraction & 0x7FFFFF)


def exponent_of(bits):
    return (bits >> 23) & 0xFF


def random_normal(rng, low=1, high=254):
    return pack(rng.randrange(2), rng.randint(low, high), rng.getrandbits(23))


def random_fraction(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return rng.getrandbits(23)
    if kind == 1:
        return rng.getrandbits(23) & ~((1 << rng.randrange(23)) - 1)  # few low bits
    if kind == 2:
        return (1 << 23) - 1 - rng.getrandbits(rng.randrange(1, 6))  # near all ones
    return rng.getrandbits(rng.randrange(1, 6))  # near zero


def random_with_exponent(rng, exponent):
    exponent = min(max(exponent, 0), 254)
    return pack(rng.randrange(2), exponent, random_fraction(rng))


def product_exponent(a, b):
    return max(exponent_of(a), 1) + max(exponent_of(b), 1) - 127


# DIRECTED SET
SPECIALS = [
    0x00000000, 0x00000001, 0x00000002, 0x00400000, MAX_SUBNORMAL, MIN_NORMAL, 0x00800001,
    0x00FFFFFF, ONE, 0x3F800001, 0x3FFFFFFF, 0x3FC00000, 0x40000000, 0x34000000, 0x33800000,
    0x1F800000, 0x5F800000, MAX_NORMAL, 0x7F000000, INF, QNAN, 0x7FFFFFFF, SNAN, 0x7FBFFFFF,
]


def directed(rng):
    cases = []
    values = SPECIALS + [value | SIGN for value in SPECIALS]

    # special classes, every combination of a small set and random pairs of the full set
    small = [0x00000000, SIGN, 0x00000001, MIN_NORMAL, ONE, ONE | SIGN, MAX_NORMAL, INF,
             INF | SIGN, QNAN, SNAN, 0xFFC00001, 0xFF800001]
    for a in small:
        for b in small:
            for c in small:
                cases.append((a, b, c))
    for _ in range(20000):
        cases.append((rng.choice(values), rng.choice(values), rng.choice(values)))

    # signed zeros from products and exact cancellation
    for a in (ONE, ONE | SIGN, 0x00000001, 0x80000001, MAX_NORMAL):
        for b in (0x00000000, SIGN):
            for c in (0x00000000, SIGN):
                cases.append((a, b, c))
    for _ in range(2000):
        a = pack(rng.randrange(2), rng.randint(64, 190), rng.getrandbits(11) << 12)
        b = pack(rng.randrange(2), rng.randint(64, 190), rng.getrandbits(11) << 12)
        product, _ = fma(a, b, SIGN)
        cases.append((a, b, product ^ SIGN))

    # ties to even, products with exactly one bit below the result
    for _ in range(2000):
        a = pack(rng.randrange(2), rng.randint(100, 150), rng.getrandbits(11) << 12 | 1 << 11)
        b = pack(rng.randrange(2), rng.randint(100, 150), rng.getrandbits(11) << 12 | 1 << 11)
        shift = rng.randint(-30, 30)
        c = pack(rng.randrange(2), max(1, min(254, product_exponent(a, b) + shift)),
                 rng.getrandbits(23) & ~0xFFF)
        cases.append((a, b, c))
        cases.append((a, b, 0))

    # overflow boundary and rounding up to infinity
    for c in (0, 0x73000000, 0xF3000000, 0x72FFFFFF, 0x73000001, MAX_NORMAL, MAX_NORMAL | SIGN):
        for b in (ONE, 0x3F800001, 0x3F7FFFFF, 0x3F7FFFFE):
            cases.append((MAX_NORMAL, b, c))
            cases.append((MAX_NORMAL | SIGN, b, c))
    for _ in range(2000):
        a = random_with_exponent(rng, rng.randint(127, 254))
        b = random_with_exponent(rng, 254 + 127 - exponent_of(a) + rng.randint(-1, 1))
        cases.append((a, b, rng.choice([0, random_with_exponent(rng, rng.randint(200, 254))])))

    # underflow boundary, subnormal results from normal operands
    for _ in range(4000):
        target = rng.randint(-30, 3)
        a = random_with_exponent(rng, rng.randint(1, 127))
        b = random_with_exponent(rng, target + 127 - exponent_of(a) + 1)
        c = rng.choice([0, SIGN, rng.getrandbits(23) | rng.randrange(2) << 31,
                        random_with_exponent(rng, rng.randint(0, 3))])
        cases.append((a, b, c))
    for fraction in (0x7FFFFF, 0x7FFFFE, 0x000000, 0x000001):
        for c in (0, 1, 0x80000001, MIN_NORMAL, MIN_NORMAL | SIGN):
            cases.append((pack(0, 63, fraction), pack(0, 63, 0x7FFFFF), c))
            cases.append((pack(0, 64, fraction), pack(0, 62, 0x400000), c))
            cases.append((pack(0, 0, fraction), 0x3F7FFFFF, c))
            cases.append((pack(0, 0, fraction), 0x3F800001, c))

    # tiny and huge addends
    for _ in range(4000):
        a = random_normal(rng, 60, 194)
        b = random_normal(rng, 60, 194)
        shift = rng.choice([rng.randint(24, 60), rng.randint(-60, -24), 200, -200])
        c = random_with_exponent(rng, product_exponent(a, b) + shift)
        if rng.randrange(4) == 0:
            c = rng.getrandbits(23) | rng.randrange(2) << 31
        cases.append((a, b, c))

    # rounding up into the next binade
    for _ in range(2000):
        a = pack(rng.randrange(2), rng.randint(100, 154), (1 << 23) - 1 - rng.getrandbits(3))
        b = pack(rng.randrange(2), rng.randint(100, 154), rng.getrandbits(3))
        c = random_with_exponent(rng, product_exponent(a, b) - rng.randint(20, 30))
        cases.append((a, b, c))
    return cases


# RANDOM SET
def close_to_product(rng, a, b):
    product, _ = fma(a, b, SIGN)
    if is_nan(product) or (product & 0x7FFFFFFF) >= INF:
        return random_normal(rng)
    kind = rng.randrange(3)
    if kind == 0:
        c = product ^ SIGN  # cancels to a few bits or exactly
        c = (c + rng.randint(-8, 8)) & 0xFFFFFFFF
    elif kind == 1:
        c = (product ^ SIGN) & ~rng.getrandbits(rng.randrange(1, 24))
    else:
        c = pack(rng.randrange(2), min(max(exponent_of(product) + rng.randint(-3, 3), 0), 254),
                 rng.getrandbits(23))
    return c


def random_cases(rng, count):
    cases = []
    for index in range(count):
        kind = index % 10
        if kind < 4:
            cases.append((rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)))
        elif kind < 7:
            a = random_with_exponent(rng, rng.randint(1, 254))
            b = random_with_exponent(rng, 254 - exponent_of(a) + rng.randint(-40, 40))
            cases.append((a, b, close_to_product(rng, a, b)))
        elif kind < 9:
            a = random_with_exponent(rng, rng.randint(0, 254))
            b = random_with_exponent(rng, 127 - exponent_of(a) + 127 + rng.randint(-127, 127))
            c = random_with_exponent(rng, product_exponent(a, b) + rng.randint(-50, 50))
            cases.append((a, b, c))
        else:
            a = random_with_exponent(rng, rng.randint(0, 80))
            b = random_with_exponent(rng, rng.randint(0, 80))
            c = rng.choice([0, SIGN, rng.getrandbits(23) | rng.randrange(2) << 31,
                            random_with_exponent(rng, rng.randint(0, 10))])
            cases.append((a, b, c))
    return cases


def main():
    parser = argparse.ArgumentParser(description="binary32 fused multiply-add vectors")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--set", choices=["directed", "random"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=120000)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = directed(rng) if args.set == "directed" else random_cases(rng, args.count)

    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "fma_vectors.txt", "w") as out:
        out.write(f"{len(cases)}\n")
        for a, b, c in cases:
            result, flags = fma(a, b, c)
            nan = int(is_nan(result))
            out.write(f"{a:08x} {b:08x} {c:08x} {result:08x} {nan} {flags:02x}\n")


if __name__ == "__main__":
    main()
