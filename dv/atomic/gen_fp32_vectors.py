#!/usr/bin/env python3
"""Write the FP32 add vectors for the atomic unit testbench.

Results come from Berkeley SoftFloat through softfloatpy, rounding to nearest even.
Every NaN result is written as the canonical 7fc00000, which is what the atomic unit returns.
"""

import argparse
import random

import softfloatpy as sf

SEED = 20240611
QNAN = 0x7FC00000
SIGN = 0x80000000
INF = 0x7F800000
MAX_NORMAL = 0x7F7FFFFF
MIN_NORMAL = 0x00800000
MAX_SUBNORMAL = 0x007FFFFF


def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def add(a, b):
    result = sf.f32_add(to_float(a), to_float(b))
    if result.is_nan():
        return QNAN
    return to_bits(result)


def make(sign, exponent, fraction):
    return (sign << 31) | (exponent << 23) | fraction


def directed():
    pairs = []
    specials = [0, SIGN, INF, INF | SIGN, QNAN, QNAN | SIGN, 0x7F800001, 0xFFA00000,
                0x3F800000, 0xBF800000, MAX_NORMAL, MAX_NORMAL | SIGN, MIN_NORMAL,
                MIN_NORMAL | SIGN, 1, 1 | SIGN, MAX_SUBNORMAL, MAX_SUBNORMAL | SIGN]
    for a in specials:
        for b in specials:
            pairs.append((a, b))

    # subnormal sums, differences and carries into the normal range
    for a, b in [(1, 1), (MAX_SUBNORMAL, 1), (0x00400000, 0x00400000), (MAX_SUBNORMAL, MAX_SUBNORMAL),
                 (MIN_NORMAL, 1 | SIGN), (MIN_NORMAL, MAX_SUBNORMAL | SIGN), (0x00800001, MIN_NORMAL | SIGN),
                 (0x01000000, 0x00800001 | SIGN), (0x00A00000, 0x00900000 | SIGN), (3, 2 | SIGN)]:
        pairs.append((a, b))
        pairs.append((b, a))

    # ties: the smaller operand is exactly half an ulp, or one and a half
    for fraction in [0, 1, 2, 3, 0x7FFFFF, 0x7FFFFE, 0x400000]:
        for exponent in [1, 24, 25, 100, 127, 200, 254]:
            a = make(0, exponent, fraction)
            for multiple in (1, 3):
                if exponent > 24:
                    b = make(0, exponent - 24, 0)
                    if multiple == 3:
                        b = make(0, exponent - 23, 0x400000)
                    pairs.append((a, b))
                    pairs.append((a | SIGN, b | SIGN))
                    pairs.append((a, b | SIGN))

    # cancellation at exponent distances of zero and one
    for exponent in [1, 2, 3, 24, 127, 254]:
        for fraction in [0, 1, 0x7FFFFF, 0x400000, 0x123456]:
            a = make(0, exponent, fraction)
            for delta in [0, 1, 2, 0x7FFFFF]:
                b = make(1, exponent, (fraction + delta) & 0x7FFFFF)
                pairs.append((a, b))
                if exponent > 1:
                    b = make(1, exponent - 1, (fraction ^ delta) & 0x7FFFFF)
                    pairs.append((a, b))
    return pairs


def random_pairs(rng, count):
    pairs = []
    for index in range(count):
        kind = index % 4
        if kind == 0:
            a = rng.getrandbits(32)
            b = rng.getrandbits(32)
        else:
            ea = rng.randint(0, 254)
            if kind == 1:
                eb = min(254, max(0, ea + rng.randint(-3, 3)))
            elif kind == 2:
                eb = min(254, max(0, ea - rng.choice([24, 25, 26, 27, 28, 40])))
            else:
                ea = rng.randint(0, 3)
                eb = rng.randint(0, 3)
            a = make(rng.getrandbits(1), ea, rng.getrandbits(23))
            b = make(rng.getrandbits(1), eb, rng.getrandbits(23))
        pairs.append((a, b))
    return pairs


def chains(rng, count, length):
    result = []
    for index in range(count):
        if index % 4 == 0:
            start = make(rng.getrandbits(1), 0, rng.getrandbits(23))
        elif index % 4 == 3:
            start = make(0, 253, rng.getrandbits(23))
        else:
            start = make(rng.getrandbits(1), rng.randint(100, 150), rng.getrandbits(23))
        value = start
        steps = []
        for _ in range(length):
            exponent = (value >> 23) & 0xFF
            if index % 4 == 0:
                operand_exponent = rng.randint(0, 2)
            else:
                operand_exponent = min(254, max(0, exponent + rng.randint(-26, 2)))
            operand = make(rng.getrandbits(1), operand_exponent, rng.getrandbits(23))
            if rng.random() < 0.05:
                operand = value ^ SIGN
            value = add(value, operand)
            steps.append((operand, value))
        result.append((start, steps))
    return result


def special_chains():
    # overflow by a rounding carry, then the forwarded infinity meets an infinity of the other sign
    half_ulp_of_max = make(0, 254 - 24, 0)
    plans = [
        (MAX_NORMAL, [half_ulp_of_max, INF | SIGN, 0x3F800000]),
        (MAX_NORMAL | SIGN, [half_ulp_of_max | SIGN, INF, QNAN]),
        (MAX_NORMAL, [MAX_NORMAL, 0xBF800000, INF | SIGN]),
        (0x7F7FFFFE, [half_ulp_of_max, half_ulp_of_max, INF | SIGN]),
        (1 | SIGN, [MAX_SUBNORMAL, MIN_NORMAL | SIGN, MIN_NORMAL, 1]),
    ]
    result = []
    for start, operands in plans:
        value = start
        steps = []
        for operand in operands:
            value = add(value, operand)
            steps.append((operand, value))
        result.append((start, steps))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(SEED)
    pairs = directed() + random_pairs(rng, 4000)
    chain_list = special_chains() + chains(rng, 24, 40)

    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"# generated by dv/atomic/gen_fp32_vectors.py with softfloatpy {sf.__version__} "
                  "(Berkeley SoftFloat), round to nearest even, NaN results written as 7fc00000, "
                  "do not edit\n")
        out.write("# P a b sum: one add, S start: chain start, C operand sum: next add on the chain\n")
        for a, b in pairs:
            out.write(f"P {a:08x} {b:08x} {add(a, b):08x}\n")
        for start, steps in chain_list:
            out.write(f"S {start:08x}\n")
            for operand, value in steps:
                out.write(f"C {operand:08x} {value:08x}\n")


if __name__ == "__main__":
    main()
