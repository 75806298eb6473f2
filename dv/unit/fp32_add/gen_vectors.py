#!/usr/bin/env python3
"""Binary32 adder and bf16 multiplier test vectors."""

import argparse
import os
import random
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
ADD_VECTORS_MIN = 200_000
MUL_VECTORS_MIN = 100_000

ADD_CLASSES = {
    "random_bits": 0,
    "class_mix": 1,
    "special_cross": 2,
    "near_cancel": 3,
    "exact_cancel": 4,
    "subnormal": 5,
    "overflow": 6,
    "tie": 7,
    "align_edge": 8,
    "zero_nan_inf": 9,
}

MUL_CLASSES = {
    "random_bits": 0,
    "class_mix": 1,
    "special_cross": 2,
    "sweep": 3,
    "underflow": 4,
    "overflow": 5,
    "subnormal_input": 6,
    "tie": 7,
}

F32_SPECIALS = [
    0x00000000, 0x00000001, 0x00000002, 0x00000003, 0x00400000, 0x007FFFFF,
    0x00800000, 0x00800001, 0x00FFFFFF, 0x01000000, 0x33800000, 0x34000000,
    0x3F7FFFFF, 0x3F800000, 0x3F800001, 0x3FC00000, 0x4B000000, 0x4B800000,
    0x7F000000, 0x7F7FFFFE, 0x7F7FFFFF, 0x7F800000, 0x7FC00000, 0x7FC00001,
    0x7FFFFFFF, 0x7F800001, 0x7FBFFFFF, 0x7FA00000,
]

BF16_SPECIALS = [
    0x0000, 0x0001, 0x0002, 0x0040, 0x007F, 0x0080, 0x0081, 0x00FF, 0x0100,
    0x1F80, 0x2000, 0x3F7F, 0x3F80, 0x3F81, 0x3FC0, 0x3FFF, 0x4000, 0x5F80,
    0x6000, 0x7F00, 0x7F7E, 0x7F7F, 0x7F80, 0x7FC0, 0x7FC1, 0x7FFF, 0x7F81,
    0x7FBF, 0x7FA0,
]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical(result):
    """Map every NaN to the canonical quiet NaN."""
    exponent = (result >> 23) & 0xFF
    fraction = result & 0x7FFFFF
    if exponent == 0xFF and fraction != 0:
        return CANONICAL_NAN
    return result


def expected_add(a_bits, b_bits):
    return canonical(bits_of(sf.f32_add(f32(a_bits), f32(b_bits))))


def expected_mul(a_half, b_half):
    """Widen both bf16 operands exactly, then multiply in binary32."""
    product = sf.f32_mul(f32(a_half << 16), f32(b_half << 16))
    return canonical(bits_of(product))


def make_f32(sign, exponent, fraction):
    assert 0 <= exponent <= 0xFF and 0 <= fraction < (1 << 23)
    return (sign << 31) | (exponent << 23) | fraction


def make_bf16(sign, exponent, fraction):
    assert 0 <= exponent <= 0xFF and 0 <= fraction < (1 << 7)
    return (sign << 15) | (exponent << 7) | fraction


def with_sign(rng, bits, width):
    return bits | (rng.getrandbits(1) << (width - 1))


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


def add_vectors(rng):
    """Yield (a, b, class) operand pairs for the adder."""
    cls = ADD_CLASSES

    # Draw uniform bit patterns
    for _ in range(60_000):
        yield rng.getrandbits(32), rng.getrandbits(32), cls["random_bits"]

    # Mix operand classes
    for _ in range(50_000):
        yield random_f32_class(rng), random_f32_class(rng), cls["class_mix"]

    # Cross every special value with every other, both signs
    signed = F32_SPECIALS + [value | 0x80000000 for value in F32_SPECIALS]
    for a_bits in signed:
        for b_bits in signed:
            yield a_bits, b_bits, cls["special_cross"]

    # Subtract operands of close exponent and similar significand
    for _ in range(25_000):
        exponent = rng.randrange(1, 255)
        fraction = rng.getrandbits(23)
        offset = rng.randrange(0, 3)
        other_exponent = min(254, max(0, exponent + rng.choice((-1, 0, 1)) * offset))
        delta = rng.randrange(-(1 << rng.randrange(1, 24)), 1 << rng.randrange(1, 24))
        other_fraction = (fraction + delta) & 0x7FFFFF
        sign = rng.getrandbits(1)
        a_bits = make_f32(sign, exponent, fraction)
        b_bits = make_f32(sign ^ 1, other_exponent, other_fraction)
        yield a_bits, b_bits, cls["near_cancel"]

    # Cancel exactly
    for _ in range(5_000):
        a_bits = random_f32_class(rng)
        yield a_bits, a_bits ^ 0x80000000, cls["exact_cancel"]

    # Add subnormals and tiny normals to reach subnormal results
    for _ in range(25_000):
        a_bits = make_f32(rng.getrandbits(1), rng.choice((0, 0, 1, 2, 3)), rng.getrandbits(23))
        b_bits = make_f32(rng.getrandbits(1), rng.choice((0, 0, 1, 2, 25, 30)), rng.getrandbits(23))
        yield a_bits, b_bits, cls["subnormal"]

    # Approach and cross the overflow threshold
    for _ in range(10_000):
        sign = rng.getrandbits(1)
        a_bits = make_f32(sign, rng.randrange(250, 255), rng.getrandbits(23))
        b_bits = make_f32(sign ^ (rng.randrange(8) == 0), rng.randrange(220, 255), rng.getrandbits(23))
        yield a_bits, b_bits, cls["overflow"]

    # Place the addend at exactly half an ulp, and just off it
    for _ in range(25_000):
        exponent = rng.randrange(1, 254)
        fraction = rng.getrandbits(23)
        a_bits = make_f32(rng.getrandbits(1), exponent, fraction)
        # Shift 24 ties when the sum carries, and 25 when it does not
        shift = rng.choice((24, 24, 25))
        half_exponent = exponent - shift + 1
        nudge = rng.choice((0, 0, 0, 1, -1))
        if half_exponent >= 1:
            b_bits = make_f32(rng.getrandbits(1), half_exponent, 0)
        else:
            b_bits = make_f32(rng.getrandbits(1), 0, 1 << (22 + half_exponent)) if half_exponent > -23 else 1
        b_bits = (b_bits & 0x80000000) | max(0, (b_bits & 0x7FFFFFFF) + nudge)
        yield a_bits, b_bits, cls["tie"]

    # Shift the minor operand across the sticky boundary
    for _ in range(15_000):
        exponent = rng.randrange(34, 255)
        diff = rng.randrange(20, 35)
        a_bits = make_f32(rng.getrandbits(1), exponent, rng.getrandbits(23))
        low_fraction = rng.choice((rng.getrandbits(23), 1 << rng.randrange(23), 0))
        b_bits = make_f32(rng.getrandbits(1), exponent - diff, low_fraction)
        if rng.getrandbits(1):
            a_bits, b_bits = b_bits, a_bits
        yield a_bits, b_bits, cls["align_edge"]

    # Combine zeros, NaNs and infinities with random operands
    quiet_nans = [0x7FC00000, 0x7FC00001, 0x7FFFFFFF, 0x7FE12345]
    signalling_nans = [0x7F800001, 0x7FBFFFFF, 0x7F812345, 0x7FA00000]
    fixed = [0x00000000, 0x7F800000] + quiet_nans + signalling_nans
    for _ in range(6_000):
        a_bits = with_sign(rng, rng.choice(fixed), 32)
        b_bits = random_f32_class(rng) if rng.getrandbits(1) else with_sign(rng, rng.choice(fixed), 32)
        if rng.getrandbits(1):
            a_bits, b_bits = b_bits, a_bits
        yield a_bits, b_bits, cls["zero_nan_inf"]


def mul_vectors(rng):
    """Yield (a, b, class) bf16 operand pairs for the multiplier."""
    cls = MUL_CLASSES

    # Draw uniform bit patterns
    for _ in range(40_000):
        yield rng.getrandbits(16), rng.getrandbits(16), cls["random_bits"]

    # Mix operand classes
    for _ in range(20_000):
        yield random_bf16_class(rng), random_bf16_class(rng), cls["class_mix"]

    # Cross every special value with every other, both signs
    signed = BF16_SPECIALS + [value | 0x8000 for value in BF16_SPECIALS]
    for a_half in signed:
        for b_half in signed:
            yield a_half, b_half, cls["special_cross"]

    # Sweep every bf16 value against a random partner
    for a_half in range(1 << 16):
        yield a_half, random_bf16_class(rng), cls["sweep"]

    # Land products in the subnormal range and just below it
    for _ in range(20_000):
        target = rng.randrange(-160, -120)
        a_exponent = rng.randrange(1, target + 255)
        b_exponent = target + 254 - a_exponent
        a_half = make_bf16(rng.getrandbits(1), a_exponent, rng.getrandbits(7))
        b_half = make_bf16(rng.getrandbits(1), b_exponent, rng.getrandbits(7))
        yield a_half, b_half, cls["underflow"]

    # Approach and cross the overflow threshold
    for _ in range(10_000):
        target = rng.randrange(120, 132)
        a_exponent = rng.randrange(target, 255)
        b_exponent = target + 254 - a_exponent
        a_half = make_bf16(rng.getrandbits(1), a_exponent, rng.getrandbits(7))
        b_half = make_bf16(rng.getrandbits(1), b_exponent, rng.getrandbits(7))
        yield a_half, b_half, cls["overflow"]

    # Multiply subnormal inputs by every kind of partner
    for _ in range(10_000):
        a_half = make_bf16(rng.getrandbits(1), 0, rng.randrange(1, 1 << 7))
        b_half = random_bf16_class(rng) if rng.getrandbits(1) else make_bf16(
            rng.getrandbits(1), rng.randrange(120, 255), rng.getrandbits(7))
        if rng.getrandbits(1):
            a_half, b_half = b_half, a_half
        yield a_half, b_half, cls["subnormal_input"]

    # Put the lowest product bit exactly at the half unit of a subnormal,
    # with an even or odd kept bit above it, and just off the tie
    for _ in range(12_000):
        low_bit = rng.randrange(0, 7)
        fraction = (((rng.getrandbits(7) >> low_bit) | 1) << low_bit) & 0x7F
        a_exponent = rng.randrange(1, 111)
        b_exponent = 111 - a_exponent - low_bit
        if b_exponent < 1:
            continue
        b_fraction = rng.choice((0, 0, 0, 1, 0x7F))
        a_half = make_bf16(rng.getrandbits(1), a_exponent, fraction)
        b_half = make_bf16(rng.getrandbits(1), b_exponent, b_fraction)
        yield a_half, b_half, cls["tie"]


def write_file(path, rows, minimum, digits, label):
    """Write the count line, then one vector per line."""
    if len(rows) < minimum:
        sys.exit(f"{label}: {len(rows)} vectors, fewer than {minimum}")
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(rows)}\n")
        for a_bits, b_bits, result, kind in rows:
            handle.write(f"{a_bits:0{digits}x} {b_bits:0{digits}x} {result:08x} {kind:02x}\n")
    print(f"{label}: wrote {len(rows)} vectors to {path}", flush=True)


def build(generator, model, label):
    rows = []
    counts = {}
    for a_bits, b_bits, kind in generator:
        rows.append((a_bits, b_bits, model(a_bits, b_bits), kind))
        counts[kind] = counts.get(kind, 0) + 1
        if len(rows) % 50_000 == 0:
            print(f"{label}: {len(rows)} vectors", flush=True)
    return rows, counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(args.seed)

    # Generate adder vectors
    add_rows, add_counts = build(add_vectors(rng), expected_add, "fp32_add")
    for name, kind in ADD_CLASSES.items():
        print(f"fp32_add: class {name}: {add_counts.get(kind, 0)}")
        if add_counts.get(kind, 0) == 0:
            sys.exit(f"fp32_add: class {name} is empty")
    write_file(os.path.join(args.out, "fp32_add.hex"), add_rows, ADD_VECTORS_MIN, 8, "fp32_add")

    # Generate multiplier vectors
    mul_rows, mul_counts = build(mul_vectors(rng), expected_mul, "bf16_mul")
    for name, kind in MUL_CLASSES.items():
        print(f"bf16_mul: class {name}: {mul_counts.get(kind, 0)}")
        if mul_counts.get(kind, 0) == 0:
            sys.exit(f"bf16_mul: class {name} is empty")
    write_file(os.path.join(args.out, "bf16_mul.hex"), mul_rows, MUL_VECTORS_MIN, 4, "bf16_mul")


if __name__ == "__main__":
    main()
