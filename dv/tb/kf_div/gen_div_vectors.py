#!/usr/bin/env python3
import argparse
import random
import struct
from fractions import Fraction
from pathlib import Path

import softfloatpy as sf

FLAG_BITS = (  # fp_flags_t order, invalid in bit 4
    (sf.ExceptionFlag.INVALID, 4),
    (sf.ExceptionFlag.INFINITE, 3),
    (sf.ExceptionFlag.OVERFLOW, 2),
    (sf.ExceptionFlag.UNDERFLOW, 1),
    (sf.ExceptionFlag.INEXACT, 0),
)

BIAS = 127
POS_ZERO = 0x00000000
NEG_ZERO = 0x80000000
ONE = 0x3F800000
TWO = 0x40000000
HALF = 0x3F000000
MIN_SUB = 0x00000001
MAX_SUB = 0x007FFFFF
MIN_NORMAL = 0x00800000
MAX_NORMAL = 0x7F7FFFFF
INF = 0x7F800000
QNANS = (0x7FC00000, 0x7FC12345, 0xFFC00001, 0xFFFFFFFF)
SNANS = (0x7F800001, 0x7FA00000, 0xFFBFFFFF, 0xFF800001)


# REFERENCE
def reference(a, b):
    sf.set_exception_flags(0)
    result = sf.f32_div(sf.Float32.from_bytes(a.to_bytes(4, "big")),
                        sf.Float32.from_bytes(b.to_bytes(4, "big")))
    raised = sf.get_exception_flags()
    flags = 0
    for flag, bit in FLAG_BITS:
        if raised & flag:
            flags |= 1 << bit
    return int.from_bytes(result.to_bytes(), "big"), flags


def pack(sign, bexp, frac):
    return (sign << 31) | (bexp << 23) | frac


def float_bits(integer):  # exact below 2^24
    return int.from_bytes(struct.pack(">f", float(integer)), "big")


def signs(a, b):
    return [(a, b), (a ^ 0x80000000, b), (a, b ^ 0x80000000), (a ^ 0x80000000, b ^ 0x80000000)]


def grid(a_center, b_center, radius):
    return [(a, b) for a in range(a_center - radius, a_center + radius + 1)
            for b in range(b_center - radius, b_center + radius + 1)]


def value(bits):
    bexp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    sig = frac if bexp == 0 else frac | 0x800000
    return Fraction(sig) * Fraction(2) ** (max(bexp, 1) - 150)


def bits_below(target):  # largest positive finite binary32 at most target
    bexp = 1
    while bexp < 254 and value(pack(0, bexp + 1, 0)) <= target:
        bexp += 1
    if target < value(pack(0, 1, 0)):
        return min(int(target / Fraction(2) ** -149), 0x7FFFFF)
    sig = min(int(target / Fraction(2) ** (bexp - 150)), 0xFFFFFF)
    return pack(0, bexp, sig & 0x7FFFFF)


# Quotients within half a subnormal ulp below 2^n ulps, for every n, found by
# rounding a target dividend down and keeping the pairs that land in the window.
def binade_round_ups(rng):
    found = []
    min_sub = Fraction(2) ** -149
    for power in range(1, 24):
        hits = 0
        for _ in range(2000):
            b = pack(0, rng.randrange(BIAS - 4, BIAS + 40), rng.randrange(1 << 23))
            target = (2**power - Fraction(rng.randrange(1, 64), 128)) * min_sub * value(b)
            a = bits_below(target)
            quotient = value(a) / value(b) / min_sub
            if 2**power - Fraction(1, 2) <= quotient < 2**power:
                found.append((a, b))
                hits += 1
                if hits == 8:
                    break
    return found


# DIRECTED CASES
def directed(rng):
    cases = []

    # zeros, infinities and NaNs against every class
    classes = [POS_ZERO, MIN_SUB, MAX_SUB, MIN_NORMAL, ONE, 0x40400000, MAX_NORMAL, INF]
    classes += list(QNANS) + list(SNANS)
    for a in classes:
        for b in classes:
            cases += signs(a, b)

    # subnormal dividends and divisors
    subnormals = [MIN_SUB, 0x00000002, 0x00000003, 0x00000005, 0x00012345, 0x00400000,
                  0x00400001, 0x005FFFFF, MAX_SUB]
    others = [ONE, TWO, HALF, 0x40400000, 0x3FC00000, 0x4B000000, 0x34000000, 0x33800000,
              MIN_NORMAL, 0x00800001, MAX_NORMAL, 0x3EAAAAAB]
    for s in subnormals:
        for x in others + subnormals:
            cases += [(s, x), (x, s), (s ^ 0x80000000, x)]

    # exact quotients
    for _ in range(200):
        q = rng.randrange(1, 1 << 12)
        d = rng.randrange(1, 1 << 12)
        n = q * d
        cases.append((float_bits(n), float_bits(d)))
    cases += [(0x40C00000, 0x40400000), (0x41100000, 0x40400000), (ONE, 0x40800000),
              (MAX_NORMAL, ONE), (MIN_NORMAL, ONE), (MAX_NORMAL, MAX_NORMAL), (MIN_SUB, MIN_SUB)]

    # ties, which a binary32 quotient reaches only in the subnormal range
    for frac in (1, 2, 3, 5, 7, 0x400001, 0x7FFFFF, 0x155555):
        for power in range(1, 26):
            cases.append((frac, pack(0, BIAS + power, 0)))
            cases.append((pack(0, 1, frac), pack(0, BIAS + power, 0)))
            cases.append((pack(1, 2, frac), pack(0, BIAS + power, 0x400000)))

    # overflow boundary from both sides, though no quotient rounds up into infinity
    cases += grid(MAX_NORMAL - 8, ONE, 8)
    cases += grid(0x7F000000, HALF, 8)
    cases += grid(0x7E800000, 0x3E800000, 4)

    # underflow boundary, subnormal quotients rounding to the smallest normal
    cases += grid(MIN_NORMAL, ONE, 10)
    cases += grid(0x00800008, 0x3F800008, 8)
    cases += grid(ONE, 0x7E800000, 8)
    cases += grid(0x01000000, TWO, 6)
    cases += grid(0x00FFFFFF, 0x40000001, 6)

    # rounding into the next binade, which only a subnormal quotient can reach
    cases += grid(ONE, ONE, 10)
    cases += grid(0x3FFFFFFF, 0x3F800001, 6)
    cases += binade_round_ups(rng)

    # subnormal quotients and the bottom of the range
    for _ in range(400):
        a = pack(rng.randrange(2), rng.randrange(0, 40), rng.randrange(1 << 23))
        b = pack(rng.randrange(2), rng.randrange(BIAS - 2, BIAS + 30), rng.randrange(1 << 23))
        cases.append((a, b))
    cases += [(MIN_SUB, TWO), (MIN_SUB, 0x40400000), (0x00000003, TWO), (MIN_NORMAL, 0x4B000000),
              (MIN_NORMAL, 0x4B800000), (MIN_NORMAL, 0x4C000000), (MIN_SUB, MAX_NORMAL)]
    return cases


# RANDOM CASES
def random_operand(rng):
    roll = rng.random()
    if roll < 0.02:
        return rng.choice([POS_ZERO, NEG_ZERO, INF, INF | 0x80000000])
    if roll < 0.03:
        return rng.choice(QNANS + SNANS)
    if roll < 0.08:
        return pack(rng.randrange(2), 0, rng.randrange(1, 1 << 23))
    return rng.getrandbits(32)


def exact_bits(sig, exp):  # binary32 of sig * 2^exp, None if not representable
    while sig and sig % 2 == 0:
        sig //= 2
        exp += 1
    top = exp + sig.bit_length() - 1
    if sig.bit_length() > 24 or top > 127:
        return None
    if top >= -126:
        return pack(0, top + BIAS, (sig << (23 - top + exp)) & 0x7FFFFF)
    if exp < -149:
        return None
    return sig << (exp + 149)


# Dividends that are exact multiples of the divisor, with short quotients
# placed around the bottom of the range, so ties and exact subnormals occur.
def multiple_case(rng):
    while True:
        divisor_bits = rng.randrange(1, 13)
        quotient_bits = rng.randrange(1, 26 - divisor_bits)
        divisor = rng.randrange(1 << (divisor_bits - 1), 1 << divisor_bits) | 1
        quotient = rng.randrange(1 << (quotient_bits - 1), 1 << quotient_bits) | 1
        quotient_exp = rng.randrange(-152, -118) - quotient_bits
        divisor_exp = rng.randrange(-100, 100) - divisor_bits
        a = exact_bits(divisor * quotient, divisor_exp + quotient_exp)
        b = exact_bits(divisor, divisor_exp)
        if a is not None and b is not None:
            return a | (rng.randrange(2) << 31), b | (rng.randrange(2) << 31)


def random_case(rng):
    kind = rng.random()
    sign_a = rng.randrange(2)
    sign_b = rng.randrange(2)
    if kind < 0.35:
        return random_operand(rng), random_operand(rng)
    if kind < 0.4:
        return multiple_case(rng)
    if kind < 0.6:
        # operands of close magnitude
        b = pack(sign_b, rng.randrange(0, 255), rng.randrange(1 << 23))
        a = (b + rng.randrange(-2048, 2049)) & 0x7FFFFFFF
        if (a >> 23) == 0xFF:
            a = b & 0x7FFFFFFF
        return a | (sign_a << 31), b
    if kind < 0.8:
        # ratios near the overflow boundary
        ea = rng.randrange(BIAS, 255)
        eb = ea - BIAS - rng.randrange(-2, 3)
        eb = min(max(eb, 0), 254)
        return (pack(sign_a, ea, rng.randrange(1 << 23)),
                pack(sign_b, eb, rng.randrange(1 << 23)))
    # ratios near and below the underflow boundary
    ea = rng.randrange(0, BIAS)
    eb = ea + BIAS - 1 + rng.randrange(-3, 28)
    eb = min(max(eb, 0), 254)
    return (pack(sign_a, ea, rng.randrange(1 << 23)),
            pack(sign_b, eb, rng.randrange(1 << 23)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--set", choices=("directed", "random"), required=True)
    parser.add_argument("--count", type=int, default=100000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)

    if args.set == "directed":
        cases = directed(rng)
    else:
        cases = [random_case(rng) for _ in range(args.count)]

    lines = [f"{len(cases)}"]
    for a, b in cases:
        result, flags = reference(a & 0xFFFFFFFF, b & 0xFFFFFFFF)
        lines.append(f"{a & 0xFFFFFFFF:08x} {b & 0xFFFFFFFF:08x} {result:08x} {flags:02x}")
    out = Path(args.out) / "div_vectors.txt"
    out.write_text("\n".join(lines) + "\n")
    print(f"{len(cases)} operations written to {out}")


if __name__ == "__main__":
    main()
