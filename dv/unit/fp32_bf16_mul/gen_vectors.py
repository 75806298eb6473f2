#!/usr/bin/env python3
"""Binary32 by bf16 multiplier test vectors, product and remainder."""

import argparse
import os
import random
import sys
from fractions import Fraction

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
VECTORS_MIN = 150_000

# The remainder is exact from this magnitude of the product up
EXACT_REMAINDER_FLOOR = Fraction(1, 2**117)

CLASSES = {
    "random_bits": 0,
    "class_mix": 1,
    "special_cross": 2,
    "subnormal_a": 3,
    "subnormal_b": 4,
    "underflow": 5,
    "low_remainder": 6,
    "overflow": 7,
    "tie": 8,
    "round_carry": 9,
    "exact": 10,
    "normal": 11,
}

F32_SPECIALS = [
    0x00000000, 0x00000001, 0x00000002, 0x00000003, 0x00400000, 0x007FFFFF,
    0x00800000, 0x00800001, 0x00FFFFFF, 0x01000000, 0x0C000000, 0x33800000,
    0x34000000, 0x3F7FFFFF, 0x3F800000, 0x3F800001, 0x3FC00000, 0x3FFFFFFF,
    0x4B000000, 0x4B800000, 0x7F000000, 0x7F7FFFFE, 0x7F7FFFFF, 0x7F800000,
    0x7FC00000, 0x7FC00001, 0x7FFFFFFF, 0x7F800001, 0x7FBFFFFF, 0x7FA00000,
]

BF16_SPECIALS = [
    0x0000, 0x0001, 0x0002, 0x0040, 0x007F, 0x0080, 0x0081, 0x00FF, 0x0100,
    0x1F80, 0x2000, 0x3F7F, 0x3F80, 0x3F81, 0x3FC0, 0x3FFF, 0x4000, 0x5F80,
    0x6000, 0x7F00, 0x7F7E, 0x7F7F, 0x7F80, 0x7FC0, 0x7FC1, 0x7FFF, 0x7F81,
    0x7FBF, 0x7FA0,
]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def f64_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def is_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def canonical(bits):
    return CANONICAL_NAN if is_nan(bits) else bits


def exact_value(bits, width):
    """Exact value of a finite binary32 (width 32) or bf16 (width 16)."""
    frac_width = 23 if width == 32 else 7
    sign = bits >> (width - 1)
    exponent = (bits >> frac_width) & 0xFF
    fraction = bits & ((1 << frac_width) - 1)
    if exponent == 0:
        value = Fraction(fraction, 2 ** (126 + frac_width))
    else:
        scale = exponent - 127 - frac_width
        significand = fraction | (1 << frac_width)
        value = Fraction(significand * 2**scale) if scale >= 0 else Fraction(significand, 2**-scale)
    return -value if sign else value


def round_f32(value, negative_zero):
    """Round an exact value to binary32, nearest even, subnormals kept."""
    if value == 0:
        return 0x80000000 if negative_zero else 0
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, -126)
    # Count units of the last place at this exponent
    units = magnitude / Fraction(2) ** (exponent - 23)
    whole = units.numerator // units.denominator
    rest = units - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    if whole == 1 << 24:
        whole >>= 1
        exponent += 1
    if exponent > 127:
        return (sign << 31) | 0x7F800000
    if whole < (1 << 23):
        return (sign << 31) | whole
    return (sign << 31) | ((exponent + 127) << 23) | (whole & 0x7FFFFF)


def expected(a_bits, b_half):
    """Product by SoftFloat, remainder from the exact product."""
    product = canonical(bits_of(sf.f32_mul(f32(a_bits), f32(b_half << 16))))
    finite_inputs = not (is_nan(a_bits) or is_inf(a_bits) or is_nan(b_half << 16) or is_inf(b_half << 16))
    if not finite_inputs or is_nan(product) or is_inf(product):
        return product, 0, None
    exact = exact_value(a_bits, 32) * exact_value(b_half, 16)
    difference = exact - exact_value(product, 32)
    remainder = round_f32(difference, difference < 0)
    return product, remainder, (exact, difference)


def remainder_by_double(a_bits, b_half, product):
    """The remainder as binary64 steps in SoftFloat: (float)(a * b - p)."""
    exact = sf.f64_mul(sf.f32_to_f64(f32(a_bits)), sf.f32_to_f64(f32(b_half << 16)))
    difference = sf.f64_sub(exact, sf.f32_to_f64(f32(product)))
    return bits_of(sf.f64_to_f32(difference))


def make_f32(sign, exponent, fraction):
    assert 0 <= exponent <= 0xFF and 0 <= fraction < (1 << 23)
    return (sign << 31) | (exponent << 23) | fraction


def make_bf16(sign, exponent, fraction):
    assert 0 <= exponent <= 0xFF and 0 <= fraction < (1 << 7)
    return (sign << 15) | (exponent << 7) | fraction


def random_f32_class(rng):
    """Draw one binary32 operand from a random class."""
    kind = rng.randrange(9)
    sign = rng.getrandbits(1)
    if kind == 0:
        return make_f32(sign, 0, 0)
    if kind == 1:
        return make_f32(sign, 0, rng.randrange(1, 1 << 23))
    if kind == 2:
        return make_f32(sign, rng.randrange(1, 32), rng.getrandbits(23))
    if kind == 3:
        return make_f32(sign, rng.randrange(1, 255), rng.getrandbits(23))
    if kind == 4:
        return make_f32(sign, rng.randrange(220, 255), rng.getrandbits(23))
    if kind == 5:
        return make_f32(sign, 0xFF, 0)
    if kind == 6:
        return make_f32(sign, 0xFF, (1 << 22) | rng.getrandbits(22))
    if kind == 7:
        return make_f32(sign, 0xFF, rng.randrange(1, 1 << 22))
    return make_f32(sign, rng.randrange(100, 156), rng.getrandbits(23))


def random_bf16_class(rng):
    """Draw one bf16 operand from a random class."""
    kind = rng.randrange(8)
    sign = rng.getrandbits(1)
    if kind == 0:
        return make_bf16(sign, 0, 0)
    if kind == 1:
        return make_bf16(sign, 0, rng.randrange(1, 1 << 7))
    if kind == 2:
        return make_bf16(sign, rng.randrange(1, 255), rng.getrandbits(7))
    if kind == 3:
        return make_bf16(sign, 0xFF, 0)
    if kind == 4:
        return make_bf16(sign, 0xFF, (1 << 6) | rng.getrandbits(6))
    if kind == 5:
        return make_bf16(sign, 0xFF, rng.randrange(1, 1 << 6))
    if kind == 6:
        return make_bf16(sign, rng.randrange(1, 40), rng.getrandbits(7))
    return make_bf16(sign, rng.randrange(100, 156), rng.getrandbits(7))


def random_subnormal_f32(rng):
    """A subnormal binary32 with a leading one at a random place."""
    top = rng.randrange(23)
    return make_f32(rng.getrandbits(1), 0, (1 << top) | (rng.getrandbits(23) & ((1 << top) - 1)))


def random_subnormal_bf16(rng):
    top = rng.randrange(7)
    return make_bf16(rng.getrandbits(1), 0, (1 << top) | (rng.getrandbits(7) & ((1 << top) - 1)))


def pair_at_exponent(rng, target):
    """Normal operands whose product lies near 2^target."""
    b_exponent = rng.randrange(max(1, target + 1), min(255, target + 254))
    a_exponent = target + 254 - b_exponent
    a_exponent = min(254, max(1, a_exponent))
    a_bits = make_f32(rng.getrandbits(1), a_exponent, rng.getrandbits(23))
    b_half = make_bf16(rng.getrandbits(1), b_exponent, rng.getrandbits(7))
    return a_bits, b_half


def vectors(rng):
    """Yield (a, b, class) operand pairs."""
    cls = CLASSES

    # Draw uniform bit patterns
    for _ in range(30_000):
        yield rng.getrandbits(32), rng.getrandbits(16), cls["random_bits"]

    # Mix operand classes
    for _ in range(25_000):
        yield random_f32_class(rng), random_bf16_class(rng), cls["class_mix"]

    # Cross every special value with every other, both signs
    signed_a = F32_SPECIALS + [value | 0x80000000 for value in F32_SPECIALS]
    signed_b = BF16_SPECIALS + [value | 0x8000 for value in BF16_SPECIALS]
    for a_bits in signed_a:
        for b_half in signed_b:
            yield a_bits, b_half, cls["special_cross"]

    # Subnormal binary32 operand by every kind of bf16, large ones included
    for _ in range(12_000):
        a_bits = random_subnormal_f32(rng)
        if rng.getrandbits(1):
            b_half = make_bf16(rng.getrandbits(1), rng.randrange(100, 255), rng.getrandbits(7))
        else:
            b_half = random_bf16_class(rng)
        yield a_bits, b_half, cls["subnormal_a"]

    # Subnormal bf16 operand by every kind of binary32
    for _ in range(8_000):
        b_half = random_subnormal_bf16(rng)
        if rng.getrandbits(1):
            a_bits = make_f32(rng.getrandbits(1), rng.randrange(100, 255), rng.getrandbits(23))
        else:
            a_bits = random_f32_class(rng)
        yield a_bits, b_half, cls["subnormal_b"]

    # Land products in the subnormal range and just around it
    for _ in range(15_000):
        a_bits, b_half = pair_at_exponent(rng, rng.randrange(-175, -120))
        yield a_bits, b_half, cls["underflow"]

    # Put products where the remainder falls below the subnormal unit
    for _ in range(12_000):
        a_bits, b_half = pair_at_exponent(rng, rng.randrange(-128, -90))
        yield a_bits, b_half, cls["low_remainder"]

    # Approach and cross the overflow threshold
    for _ in range(8_000):
        a_bits, b_half = pair_at_exponent(rng, rng.randrange(120, 132))
        yield a_bits, b_half, cls["overflow"]

    # Make the dropped bits exactly half a unit, or one off it
    # With an odd bf16 significand the low product bits can be chosen through
    # its inverse modulo 256. A product of 32 bits rounds at bit 8 and one of
    # 31 bits at bit 7, so both halves are aimed at.
    made = 0
    while made < 12_000:
        b_sig = 0x80 | rng.getrandbits(7) | 1
        inverse = pow(b_sig, -1, 256)
        half = rng.choice((0x80, 0x40))
        target = (half + rng.choice((0, 0, 0, 1, -1))) & 0xFF
        a_sig = (1 << 23) | (rng.getrandbits(15) << 8) | ((target * inverse) & 0xFF)
        if a_sig >= (1 << 24):
            continue
        product = a_sig * b_sig
        if (half == 0x80) != (product >= (1 << 31)):
            continue
        target_exponent = rng.choice((rng.randrange(-100, 100), rng.randrange(-126, -110)))
        b_exponent = rng.randrange(max(1, target_exponent + 1), min(255, target_exponent + 254))
        a_exponent = min(254, max(1, target_exponent + 254 - b_exponent))
        a_bits = make_f32(rng.getrandbits(1), a_exponent, a_sig & 0x7FFFFF)
        b_half = make_bf16(rng.getrandbits(1), b_exponent, b_sig & 0x7F)
        made += 1
        yield a_bits, b_half, cls["tie"]

    # Round up across a binade, and to the overflow threshold
    for _ in range(6_000):
        a_exponent = rng.choice((rng.randrange(1, 255), 254, 127, 1))
        a_bits = make_f32(rng.getrandbits(1), a_exponent, 0x7FFFFF - rng.randrange(4))
        b_exponent = rng.choice((127, 128, 126, rng.randrange(1, 255)))
        b_half = make_bf16(rng.getrandbits(1), b_exponent, rng.choice((0, 1, 0x7F)))
        yield a_bits, b_half, cls["round_carry"]

    # Multiply operands whose product fits the significand, either sign
    for _ in range(8_000):
        a_bits = make_f32(rng.getrandbits(1), rng.randrange(1, 255), rng.getrandbits(15) << 8)
        b_half = make_bf16(rng.getrandbits(1), rng.randrange(1, 255), rng.getrandbits(7))
        if rng.getrandbits(1):
            a_bits = make_f32(a_bits >> 31, (a_bits >> 23) & 0xFF, rng.getrandbits(23))
            b_half = make_bf16(b_half >> 15, (b_half >> 7) & 0xFF, 0)
        yield a_bits, b_half, cls["exact"]

    # Products in the middle of the range
    for _ in range(25_000):
        a_bits, b_half = pair_at_exponent(rng, rng.randrange(-100, 100))
        yield a_bits, b_half, cls["normal"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(args.seed)

    rows = []
    counts = {}
    disagreements = 0
    inexact_rounded = 0
    nonzero_remainders = 0
    for a_bits, b_half, kind in vectors(rng):
        product, remainder, exact = expected(a_bits, b_half)

        # Check the reference against an independent rounding and the
        # binary64 formula, and check the remainder's exactness claim
        if exact is not None:
            value, difference = exact
            if round_f32(value, value < 0 or (value == 0 and (a_bits >> 31) ^ (b_half >> 15))) != product:
                disagreements += 1
                print(f"reference: {a_bits:08x} * {b_half:04x}: SoftFloat {product:08x} "
                      f"differs from exact rounding", flush=True)
            if remainder_by_double(a_bits, b_half, product) != remainder:
                disagreements += 1
                print(f"reference: {a_bits:08x} * {b_half:04x}: remainder {remainder:08x} "
                      f"differs from the binary64 formula", flush=True)
            if difference == 0 and remainder != 0:
                disagreements += 1
            if abs(exact_value(product, 32)) >= EXACT_REMAINDER_FLOOR:
                if exact_value(remainder, 32) != difference:
                    disagreements += 1
                    print(f"reference: {a_bits:08x} * {b_half:04x}: remainder not exact", flush=True)
            elif exact_value(remainder, 32) != difference:
                inexact_rounded += 1
                if abs(exact_value(remainder, 32) - difference) > Fraction(1, 2**150):
                    disagreements += 1
            if remainder & 0x7FFFFFFF:
                nonzero_remainders += 1

        rows.append((a_bits, b_half, product, remainder, kind))
        counts[kind] = counts.get(kind, 0) + 1
        if len(rows) % 50_000 == 0:
            print(f"fp32_bf16_mul: {len(rows)} vectors", flush=True)

    for name, kind in CLASSES.items():
        print(f"fp32_bf16_mul: class {name}: {counts.get(kind, 0)}")
        if counts.get(kind, 0) == 0:
            sys.exit(f"fp32_bf16_mul: class {name} is empty")
    print(f"fp32_bf16_mul: {nonzero_remainders} nonzero remainders, "
          f"{inexact_rounded} rounded below 2^-117")
    if disagreements:
        sys.exit(f"fp32_bf16_mul: {disagreements} reference disagreements")
    if len(rows) < VECTORS_MIN:
        sys.exit(f"fp32_bf16_mul: {len(rows)} vectors, fewer than {VECTORS_MIN}")

    path = os.path.join(args.out, "fp32_bf16_mul.hex")
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(rows)}\n")
        for a_bits, b_half, product, remainder, kind in rows:
            handle.write(f"{a_bits:08x} {b_half:04x} {product:08x} {remainder:08x} {kind:02x}\n")
    print(f"fp32_bf16_mul: wrote {len(rows)} vectors to {path}", flush=True)


if __name__ == "__main__":
    main()
