# Replay arithmetic against SoftFloat

import argparse
import os
import random
import struct
import subprocess
import sys
from fractions import Fraction

import numpy as np
import softfloatpy as sf

import ion_replay as rp

CANON = 0x7FC00000


# Scalar reference written step by step from the arithmetic rules

def sf32(u):
    return sf.Float32.from_bytes(int(u).to_bytes(4, "big"))


def u32(f):
    return int.from_bytes(f.to_bytes(), "big")


def is_nan(u):
    return (u & 0x7F800000) == 0x7F800000 and (u & 0x007FFFFF) != 0


def is_inf(u):
    return (u & 0x7FFFFFFF) == 0x7F800000


def is_zero(u):
    return (u & 0x7FFFFFFF) == 0


def sign(u):
    return u >> 31


def canon(u):
    return CANON if is_nan(u) else u


def ref_add(a, b):
    return canon(u32(sf.f32_add(sf32(a), sf32(b))))


def ref_sub(a, b):
    return ref_add(a, b ^ 0x80000000)


def ref_mul(a, b):
    return canon(u32(sf.f32_mul(sf32(a), sf32(b))))


def ref_gt(a, b):
    return sf.f32_lt_quiet(sf32(b), sf32(a))


def ref_max(s, p):
    if is_nan(s) or is_nan(p):
        return CANON
    if ref_gt(p, s):
        return p
    if is_zero(s) and is_zero(p) and sign(s) != sign(p):
        return 0
    return s


def opposite_inf(a, b):
    return is_inf(a) and is_inf(b) and sign(a) != sign(b)


def ref_kahan(s, c, p):
    if is_nan(s) or is_nan(p) or opposite_inf(s, p):
        return CANON, 0
    if is_inf(s):
        return s, c
    if is_inf(p):
        return p, 0
    y = ref_add(p, c)
    t = ref_add(s, y)
    if is_inf(t):
        return t, 0
    z = ref_sub(t, s)
    return t, ref_sub(y, z)


def ref_node(s1, c1, s2, c2):
    if is_nan(s1) or is_nan(s2) or opposite_inf(s1, s2):
        return CANON, 0
    if is_inf(s1):
        return s1, 0
    if is_inf(s2):
        return s2, 0
    a, b = (s1, s2) if (s1 & 0x7FFFFFFF) >= (s2 & 0x7FFFFFFF) else (s2, s1)
    s = ref_add(a, b)
    if is_inf(s):
        return s, 0
    z = ref_sub(s, a)
    e = ref_sub(b, z)
    return s, ref_add(ref_add(c1, c2), e)


def ref_kahan_lo(s, c, p_hi, p_lo):
    if is_nan(s) or is_nan(p_hi) or opposite_inf(s, p_hi):
        return CANON, 0
    if is_inf(s):
        return s, c
    if is_inf(p_hi):
        return p_hi, 0
    y = ref_add(p_hi, c)
    t = ref_add(s, y)
    if is_inf(t):
        return t, 0
    z = ref_sub(t, s)
    return t, ref_add(ref_sub(y, z), p_lo)


def ref_dequant(q, scale, bias):
    return ref_add(ref_mul(scale, u32(sf.ui32_to_f32(sf.UInt32.from_int(q)))), bias)


def f64_bits(f):
    return int.from_bytes(f.to_bytes(), "big")


def exact32(u):
    return Fraction(struct.unpack(">f", u.to_bytes(4, "big"))[0])


def exact64(f):
    return Fraction(struct.unpack(">d", f64_bits(f).to_bytes(8, "big"))[0])


def ref_split(x, w16):
    """p_hi and p_lo through SoftFloat's binary64, and whether each step was exact."""
    w = w16 << 16
    p_hi = ref_mul(x, w)
    if is_nan(p_hi) or is_inf(p_hi):
        return p_hi, 0, True
    x64 = sf.f32_to_f64(sf32(x))
    w64 = sf.f32_to_f64(sf32(w))
    product = sf.f64_mul(x64, w64)
    remainder = sf.f64_sub(product, sf.f32_to_f64(sf32(p_hi)))
    p_lo = canon(u32(sf.f64_to_f32(remainder)))
    exact = exact32(x) * exact32(w)
    steps_exact = exact64(product) == exact and exact64(remainder) == exact - exact32(p_hi)
    return p_hi, p_lo, steps_exact


def ref_pool_q8(mode, xs, weights):
    """xs: list of lists of binary32 words (dequantized); returns binary32 words."""
    n = len(xs)
    if n == 0:
        return None
    out = []
    for e in range(len(xs[0])):
        parts = [None] * 8
        for i in range(n):
            if mode == 1:
                p_hi, p_lo, _ = ref_split(xs[i][e], weights[i])
            else:
                p_hi, p_lo = canon(xs[i][e]), 0
            k = i % 8
            if parts[k] is None:
                parts[k] = (p_hi, p_lo)
            elif mode == 2:
                parts[k] = (ref_max(parts[k][0], p_hi), 0)
            elif mode == 1:
                parts[k] = ref_kahan_lo(parts[k][0], parts[k][1], p_hi, p_lo)
            else:
                parts[k] = ref_kahan(parts[k][0], parts[k][1], p_hi)
        out.append(merge_scalar(mode, parts))
    return out


def merge_scalar(mode, parts):
    level = parts
    while len(level) > 1:
        nxt = []
        for left, right in zip(level[0::2], level[1::2]):
            if left is None and right is None:
                nxt.append(None)
            elif left is None or right is None:
                one = left if right is None else right
                nxt.append(one if mode == 2 else ref_pass(*one))
            elif mode == 2:
                nxt.append((ref_max(left[0], right[0]), 0))
            else:
                nxt.append(ref_node(left[0], left[1], right[0], right[1]))
        level = nxt
    s, c = level[0]
    return s if mode == 2 else ref_add(s, c)


def ref_pass(s, c):
    return (0 if s == 0x80000000 else s), (0 if c == 0x80000000 else c)


def ref_bf16(u):
    if is_nan(u):
        return 0x7FC0
    return ((u + 0x7FFF + ((u >> 16) & 1)) >> 16) & 0xFFFF


def ref_pool(mode, rows, weights):
    """rows: list of lists of bf16 words; returns binary32 words."""
    n = len(rows)
    dim = len(rows[0]) if n else 0
    if n == 0:
        return None
    out = []
    for e in range(dim):
        parts = [None] * 8
        for i in range(n):
            x = rows[i][e] << 16
            p = ref_mul(x, weights[i] << 16) if mode == 1 else canon(x)
            k = i % 8
            if parts[k] is None:
                parts[k] = (p, 0)
            elif mode == 2:
                parts[k] = (ref_max(parts[k][0], p), 0)
            else:
                parts[k] = ref_kahan(parts[k][0], parts[k][1], p)
        level = parts
        while len(level) > 1:
            nxt = []
            for left, right in zip(level[0::2], level[1::2]):
                if left is None and right is None:
                    nxt.append(None)
                elif left is None or right is None:
                    one = left if right is None else right
                    nxt.append(one if mode == 2 else ref_pass(*one))
                elif mode == 2:
                    nxt.append((ref_max(left[0], right[0]) if not (is_nan(left[0]) or is_nan(right[0]))
                                else CANON, 0))
                else:
                    nxt.append(ref_node(left[0], left[1], right[0], right[1]))
            level = nxt
        s, c = level[0]
        out.append(s if mode == 2 else ref_add(s, c))
    return out


# Operand patterns

SPECIALS = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x00400000, 0x3F800000, 0xBF800000, 0x3F800001,
    0x33800000, 0xB3800000, 0x34000000, 0x4B800000, 0x7F7FFFFF, 0xFF7FFFFF,
    0x7F000000, 0xFF000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
    0x7F800001, 0x7FA00000, 0xFFFFFFFF, 0x3F808000, 0x3F818000, 0x3F807FFF,
    0x00008000, 0x00018000, 0x7F7F8000, 0x7F7F7FFF,
]


class Patterns:
    def __init__(self, seed):
        self.rng = random.Random(seed)

    def any_bits(self):
        return self.rng.getrandbits(32)

    def value(self):
        r = self.rng.random()
        if r < 0.08:
            return self.rng.choice(SPECIALS)
        if r < 0.15:
            return (self.rng.getrandbits(1) << 31) | self.rng.getrandbits(23)
        if r < 0.35:
            return self.any_bits()
        exponent = self.rng.randint(90, 165)
        return (self.rng.getrandbits(1) << 31) | (exponent << 23) | self.rng.getrandbits(23)

    def near(self, u):
        # Same or nearby exponent, either sign, to force cancellation
        if is_nan(u) or is_inf(u):
            return self.value()
        exponent = (u >> 23) & 0xFF
        exponent = min(254, max(0, exponent + self.rng.randint(-2, 2)))
        mantissa = (u & 0x7FFFFF) ^ self.rng.getrandbits(self.rng.randint(0, 23))
        return (self.rng.getrandbits(1) << 31) | (exponent << 23) | mantissa

    def small_of(self, u):
        # A compensation-sized value about 2^-24 of u, sometimes anything
        if self.rng.random() < 0.2:
            return self.value()
        exponent = (u >> 23) & 0xFF
        exponent = max(0, exponent - self.rng.randint(20, 30))
        return (self.rng.getrandbits(1) << 31) | (exponent << 23) | self.rng.getrandbits(23)

    def bf16(self):
        r = self.rng.random()
        if r < 0.03:
            return self.rng.choice([0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0x0001, 0x8080])
        if r < 0.1:
            return self.rng.getrandbits(16)
        exponent = self.rng.randint(100, 150)
        return (self.rng.getrandbits(1) << 15) | (exponent << 7) | self.rng.getrandbits(7)


# Checks

class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def compare(self, name, got, want, inputs):
        got = [int(g) for g in got]
        bad = [i for i in range(len(want)) if got[i] != want[i]]
        self.passed += len(want) - len(bad)
        self.failed += len(bad)
        for i in bad[:5]:
            print(f"FAIL {name}: inputs {inputs[i]} replay {got[i]:#010x} reference {want[i]:#010x}")
        print(f"{name}: {len(want) - len(bad)} of {len(want)} cases agree")

    def expect(self, name, ok, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {name} {detail}")
        print(f"{name}: {'ok' if ok else 'failed'}")


def u32_array(values):
    return np.array(values, dtype=np.uint32)


def vec(values):
    return rp.from_bits(u32_array(values))


def check_primitives(t, pat, count):
    a = [pat.value() for _ in range(count)] + [x for x in SPECIALS for _ in SPECIALS]
    b = [pat.near(x) if i % 2 else pat.value() for i, x in enumerate(a[:count])] + \
        [y for _ in SPECIALS for y in SPECIALS]
    inputs = [(hex(x), hex(y)) for x, y in zip(a, b)]
    t.compare("add", rp.bits(rp.add(vec(a), vec(b))), [ref_add(x, y) for x, y in zip(a, b)], inputs)
    t.compare("sub", rp.bits(rp.sub(vec(a), vec(b))), [ref_sub(x, y) for x, y in zip(a, b)], inputs)
    t.compare("mul", rp.bits(rp.mul(vec(a), vec(b))), [ref_mul(x, y) for x, y in zip(a, b)], inputs)
    t.compare("max", rp.bits(rp.max_step(vec(a), vec(b))), [ref_max(x, y) for x, y in zip(a, b)], inputs)

    # Exact bf16 products, including subnormal and overflowing ones
    hx = [pat.bf16() for _ in range(count)]
    hw = [pat.bf16() for _ in range(count)]
    got = rp.bits(rp.mul(rp.wide(hx), rp.wide(hw)))
    t.compare("bf16 product", got, [ref_mul(x << 16, w << 16) for x, w in zip(hx, hw)],
              [(hex(x), hex(w)) for x, w in zip(hx, hw)])


def check_widen(t):
    every = np.arange(65536, dtype=np.uint32)
    got = rp.bits(rp.wide(every.astype(np.uint16)))
    want = every << 16
    nan = np.array([is_nan(int(u)) for u in want])
    # A NaN may come back quieted; the rules canonicalize it before use
    got_nan = np.array([is_nan(int(u)) for u in got])
    agree = np.where(nan, got_nan, got == want)
    bad = np.nonzero(~agree)[0]
    t.passed += int(agree.sum())
    t.failed += len(bad)
    for i in bad[:5]:
        print(f"FAIL widen: {int(every[i]):#06x} gave {int(got[i]):#010x}")
    print(f"widen: {int(agree.sum())} of 65536 bf16 patterns agree")
    canon_bits = rp.bits(rp.products(rp.MODE_SUM, every.astype(np.uint16).reshape(1, -1), None))[0]
    want_canon = np.where(nan, np.uint32(CANON), want)
    ok = np.array_equal(canon_bits, want_canon)
    t.expect("canonical sum-mode products of every bf16 pattern", ok)


def check_bf16_rounding(t, pat, count):
    rng = pat.rng
    samples = [rng.getrandbits(32) for _ in range(count)]
    tails = [0x0000, 0x0001, 0x7FFF, 0x8000, 0x8001, 0xFFFF, 0x7FFE, 0xC000]
    samples += [(hi << 16) | tail for hi in range(0, 65536, 7) for tail in tails]
    samples += SPECIALS
    got = rp.to_bf16_bits(vec(samples))
    t.compare("bf16 rounding", got, [ref_bf16(u) for u in samples], [hex(u) for u in samples])
    finite = [u for u in samples[:4096] if not is_nan(u)]
    soft = [int.from_bytes(sf32(u).to_bf16().to_bytes(), "big") for u in finite]
    t.compare("bf16 rounding against SoftFloat", [ref_bf16(u) for u in finite], soft,
              [hex(u) for u in finite])


def check_kahan(t, pat, count):
    s = [pat.value() for _ in range(count)]
    c = [pat.small_of(x) if i % 3 else 0 for i, x in enumerate(s)]
    p = [pat.near(x) if i % 2 else pat.value() for i, x in enumerate(s)]
    # Sums that overflow
    for _ in range(64):
        big = (pat.rng.getrandbits(1) << 31) | (254 << 23) | pat.rng.getrandbits(23)
        s.append(big)
        c.append(0)
        p.append(big)
    got_s, got_c = rp.kahan_step(vec(s), vec(c), vec(p))
    want = [ref_kahan(a, b, d) for a, b, d in zip(s, c, p)]
    inputs = [(hex(a), hex(b), hex(d)) for a, b, d in zip(s, c, p)]
    t.compare("Kahan step sum", rp.bits(got_s), [w[0] for w in want], inputs)
    t.compare("Kahan step compensation", rp.bits(got_c), [w[1] for w in want], inputs)


def check_node(t, pat, count):
    s1 = [pat.value() for _ in range(count)]
    s2 = [pat.near(x) if i % 2 else pat.value() for i, x in enumerate(s1)]
    c1 = [pat.small_of(x) if i % 4 else 0 for i, x in enumerate(s1)]
    c2 = [pat.small_of(x) if i % 5 else 0x80000000 for i, x in enumerate(s2)]
    # Equal magnitudes of both signs, and zeros of both signs
    for a in (0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x7F800000, 0xFF800000):
        for b in (0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x7F800000, 0xFF800000):
            for ca in (0x00000000, 0x80000000):
                for cb in (0x00000000, 0x80000000):
                    s1.append(a)
                    s2.append(b)
                    c1.append(ca)
                    c2.append(cb)
    got_s, got_c = rp.merge_node(vec(s1), vec(c1), vec(s2), vec(c2))
    want = [ref_node(a, b, c, d) for a, b, c, d in zip(s1, c1, s2, c2)]
    inputs = [(hex(a), hex(b), hex(c), hex(d)) for a, b, c, d in zip(s1, c1, s2, c2)]
    t.compare("merge node sum", rp.bits(got_s), [w[0] for w in want], inputs)
    t.compare("merge node compensation", rp.bits(got_c), [w[1] for w in want], inputs)

    # One absent input
    got = rp.merge_pass((vec(s1), vec(c1)))
    want = [ref_pass(a, b) for a, b in zip(s1, c1)]
    t.compare("absent-input pass sum", rp.bits(got[0]), [w[0] for w in want], inputs)
    t.compare("absent-input pass compensation", rp.bits(got[1]), [w[1] for w in want], inputs)

    # Final addition
    got = rp.final_add(vec(s1), vec(c1))
    t.compare("final addition", rp.bits(got), [ref_add(a, b) for a, b in zip(s1, c1)], inputs)


def random_bag(pat, n, dim, special_rate):
    rows = []
    for _ in range(n):
        row = []
        for _ in range(dim):
            if pat.rng.random() < special_rate:
                row.append(pat.rng.choice([0x7F80, 0xFF80, 0x7FC0, 0x0000, 0x8000, 0x0001]))
            else:
                exponent = pat.rng.randint(110, 140)
                row.append((pat.rng.getrandbits(1) << 15) | (exponent << 7) | pat.rng.getrandbits(7))
        rows.append(row)
    weights = [pat.bf16() if pat.rng.random() < 0.2 else
               (pat.rng.getrandbits(1) << 15) | (pat.rng.randint(118, 132) << 7) | pat.rng.getrandbits(7)
               for _ in range(n)]
    return rows, weights


def check_bags(t, pat, count):
    sizes = list(range(0, 20)) + [23, 24, 25, 31, 33, 64, 100, 257]
    agree = 0
    total = 0
    for k in range(count):
        n = sizes[k % len(sizes)]
        mode = k % 3
        rate = 0.0 if k % 4 else 0.02
        rows, weights = random_bag(pat, n, 16, rate)
        arr = np.array(rows, dtype=np.uint16).reshape(n, 16)
        got = rp.bits(rp.pool_bag(mode, arr, np.array(weights, dtype=np.uint16)))
        want = ref_pool(mode, rows, weights) or [0] * 16
        total += 16
        bad = [e for e in range(16) if int(got[e]) != want[e]]
        agree += 16 - len(bad)
        t.passed += 16 - len(bad)
        t.failed += len(bad)
        for e in bad[:2]:
            print(f"FAIL bag of {n} rows, mode {mode}, element {e}: replay {int(got[e]):#010x} "
                  f"reference {want[e]:#010x}")
    print(f"whole bags: {agree} of {total} elements agree over {count} bags")


def check_directed(t):
    # Rows 0 and 8 share partial 0, whose rounding error of 2^-25 must reach the
    # tree with its own sign, so the exact sum 0.75 * 2^-23 (0x33C00000) comes out
    rows = np.array([[0x3F80], [0xBF80], [0], [0], [0], [0], [0], [0], [0x33C0]], dtype=np.uint16)
    got = int(rp.bits(rp.pool_bag(rp.MODE_SUM, rows, None))[0])
    t.expect("compensation sign of a partial in the tree", got == 0x33C00000, f"gave {got:#010x}")

    # One row of -0 leaves the tree as +0 in sum mode and as -0 in max mode
    rows = np.array([[0x8000]], dtype=np.uint16)
    got = [int(rp.bits(rp.pool_bag(mode, rows, np.array([0x3F80], dtype=np.uint16)))[0]) for mode in range(3)]
    t.expect("single -0 row in each mode", got == [0, 0, 0x80000000], str([hex(g) for g in got]))

    # Infinity then its opposite in one partial, and a lone infinity through the tree
    rows = np.array([[0x7F80, 0x7F80]] + [[0, 0]] * 7 + [[0xFF80, 0x3F80]], dtype=np.uint16)
    got = [int(g) for g in rp.bits(rp.pool_bag(rp.MODE_SUM, rows, None))]
    t.expect("infinities in one partial", got == [CANON, 0x7F800000], str([hex(g) for g in got]))


# Q8 steps

def q8_scale_bias(pat, wild=0.4):
    """Scale and bias of a Q8 row: ordinary rows with a zero point, or any pattern."""
    r = pat.rng.random()
    if r >= wild:
        exponent = pat.rng.randint(100, 140)
        scale = (pat.rng.getrandbits(1) << 31) | (exponent << 23) | pat.rng.getrandbits(23)
        zero_point = pat.rng.randint(0, 255)
        bias = ref_mul(scale ^ 0x80000000, u32(sf.ui32_to_f32(sf.UInt32.from_int(zero_point))))
        if pat.rng.random() < 0.5:
            bias = pat.near(bias)
        return scale, bias
    return pat.value(), pat.value()


def q8_code(pat):
    r = pat.rng.random()
    if r < 0.1:
        return pat.rng.choice([0, 1, 127, 128, 255])
    return pat.rng.getrandbits(8)


def tiny_or_value(pat):
    # Values whose products with a bf16 weight land near 2^-117 and below
    if pat.rng.random() < 0.3:
        exponent = pat.rng.randint(0, 20)
        return (pat.rng.getrandbits(1) << 31) | (exponent << 23) | pat.rng.getrandbits(23)
    return pat.value()


def check_q8_steps(t, pat, count):
    # Dequantization against SoftFloat
    codes = [q8_code(pat) for _ in range(count)]
    pairs = [q8_scale_bias(pat) for _ in range(count)]
    got = rp.bits(rp.dequant(np.array(codes, dtype=np.uint8).reshape(-1, 1),
                             u32_array([s for s, _ in pairs]), u32_array([b for _, b in pairs])))[:, 0]
    want = [ref_dequant(q, s, b) for q, (s, b) in zip(codes, pairs)]
    t.compare("dequantization", got, want, [(q, hex(s), hex(b)) for q, (s, b) in zip(codes, pairs)])

    # Every code of a few rows, against SoftFloat
    every = np.arange(256, dtype=np.uint8).reshape(1, -1)
    for scale, bias in [(0x3F800001, 0xBF800000), (0x3C008081, 0xC3000000), (0x00000001, 0x80000000),
                        (0x7F7FFFFF, 0x00000000), (0x7F800000, 0xFF800000)]:
        got = rp.bits(rp.dequant(every, u32_array([scale]), u32_array([bias])))[0]
        t.compare(f"dequantization of every code, scale {scale:#010x} bias {bias:#010x}", got,
                  [ref_dequant(q, scale, bias) for q in range(256)], list(range(256)))

    # Split products against SoftFloat's binary64 and the exact product
    xs = [tiny_or_value(pat) for _ in range(count)]
    ws = [pat.bf16() for _ in range(count)]
    p_hi, p_lo, exact = rp.split_products(vec(xs).reshape(-1, 1), np.array(ws, dtype=np.uint16))
    want = [ref_split(x, w) for x, w in zip(xs, ws)]
    inputs = [(hex(x), hex(w)) for x, w in zip(xs, ws)]
    t.compare("p_hi", rp.bits(p_hi)[:, 0], [w[0] for w in want], inputs)
    t.compare("p_lo", rp.bits(p_lo)[:, 0], [w[1] for w in want], inputs)
    t.expect("binary64 product and remainder are exact", all(w[2] for w in want))

    # The remainder is exact from |p_hi| >= 2^-117 and within 2^-150 below
    exact_ok = bound_ok = 0
    inexact = 0
    bad = []
    for (x, w), (hi, lo, _) in zip(zip(xs, ws), want):
        if is_nan(hi) or is_inf(hi):
            continue
        product = exact32(x) * exact32(w << 16)
        error = abs(product - exact32(hi) - exact32(lo))
        if exact32(hi) == 0 or abs(exact32(hi)) < Fraction(1, 2 ** 117):
            if error <= Fraction(1, 2 ** 150):
                bound_ok += 1
            else:
                bad.append((hex(x), hex(w), "error above 2^-150"))
            inexact += error != 0
        elif error == 0:
            exact_ok += 1
        else:
            bad.append((hex(x), hex(w), "inexact remainder above 2^-117"))
        if error == 0 and product == exact32(hi) and lo != 0:
            bad.append((hex(x), hex(w), "exact product with p_lo other than +0"))
    for case in bad[:5]:
        print(f"FAIL remainder rule: {case}")
    t.passed += exact_ok + bound_ok
    t.failed += len(bad)
    print(f"remainder rule: {exact_ok} exact above 2^-117, {bound_ok} within 2^-150 below "
          f"({inexact} inexact), {len(bad)} violations")
    t.expect("the remainder cases reach below 2^-117 and round there", inexact > 0 and bound_ok > 0)

    # Kahan step with p_lo
    s = [pat.value() for _ in range(count)]
    c = [pat.small_of(x) if i % 3 else (0x80000000 if i % 2 else 0) for i, x in enumerate(s)]
    hi = [pat.near(x) if i % 2 else pat.value() for i, x in enumerate(s)]
    lo = [pat.small_of(x) if i % 5 else (0x80000000 if i % 2 else 0) for i, x in enumerate(hi)]
    for a in (0x00000000, 0x80000000):
        for b in (0x00000000, 0x80000000):
            for d in (0x00000000, 0x80000000):
                for g in (0x00000000, 0x80000000):
                    s.append(a)
                    c.append(b)
                    hi.append(d)
                    lo.append(g)
    got_s, got_c = rp.kahan_step(vec(s), vec(c), vec(hi), None, vec(lo))
    want = [ref_kahan_lo(a, b, d, g) for a, b, d, g in zip(s, c, hi, lo)]
    inputs = [(hex(a), hex(b), hex(d), hex(g)) for a, b, d, g in zip(s, c, hi, lo)]
    t.compare("Kahan step with p_lo, sum", rp.bits(got_s), [w[0] for w in want], inputs)
    t.compare("Kahan step with p_lo, compensation", rp.bits(got_c), [w[1] for w in want], inputs)


def random_q8_bag(pat, n, dim):
    codes = [[q8_code(pat) for _ in range(dim)] for _ in range(n)]
    wild = 0.3 if pat.rng.random() < 0.2 else 0.01
    pairs = [q8_scale_bias(pat, wild) for _ in range(n)]
    weights = [pat.bf16() if pat.rng.random() < 0.2 else
               (pat.rng.getrandbits(1) << 15) | (pat.rng.randint(118, 132) << 7) | pat.rng.getrandbits(7)
               for _ in range(n)]
    return codes, [s for s, _ in pairs], [b for _, b in pairs], weights


def check_q8_bags(t, pat, count):
    sizes = list(range(0, 20)) + [23, 24, 25, 31, 33, 64, 100]
    agree = total = nan = 0
    for k in range(count):
        n = sizes[k % len(sizes)]
        mode = k % 3
        codes, scale, bias, weights = random_q8_bag(pat, n, 16)
        rows = rp.Q8Rows(np.array(codes, dtype=np.uint8).reshape(n, 16), scale, bias)
        got = rp.bits(rp.pool_bag(mode, rows, np.array(weights, dtype=np.uint16)))
        xs = [[ref_dequant(q, scale[i], bias[i]) for q in codes[i]] for i in range(n)]
        want = ref_pool_q8(mode, xs, weights) or [0] * 16
        bad = [e for e in range(16) if int(got[e]) != want[e]]
        total += 16
        nan += sum(is_nan(w) for w in want)
        agree += 16 - len(bad)
        t.passed += 16 - len(bad)
        t.failed += len(bad)
        for e in bad[:2]:
            print(f"FAIL Q8 bag of {n} rows, mode {mode}, element {e}: replay {int(got[e]):#010x} "
                  f"reference {want[e]:#010x}")
    print(f"whole Q8 bags: {agree} of {total} elements agree over {count} bags, {nan} of them NaN")


def q8_pool_one(mode, codes, scale, bias, weights):
    rows = rp.Q8Rows(np.array(codes, dtype=np.uint8).reshape(len(codes), -1), scale, bias)
    return [int(g) for g in rp.bits(rp.pool_bag(mode, rows, np.array(weights, dtype=np.uint16)))]


def check_q8_directed(t):
    # Dequantizing before the weight gives w*x = 2^-23 + 2^-30, which binary32 holds
    got = q8_pool_one(1, [[1]], [0x3F800001], [0xBF800000], [0x3F81])
    t.expect("folded-weight case gives the exact w*x", got == [0x34010000], str([hex(g) for g in got]))

    # p_lo = 2^-30 survives the tree once the high parts cancel
    got = q8_pool_one(1, [[1], [1]], [0x3F800001, 0xBF810001], [0, 0], [0x3F81, 0x3F80])
    t.expect("p_lo reaches the result", got == [0x30800000], str([hex(g) for g in got]))

    # The fifth addition turns a tie into a round-up in a later row
    got = q8_pool_one(1, [[1]] + [[0]] * 7 + [[1]], [0x3F800000] * 8 + [0x3F800001], [0] * 9, [0x3F81] * 9)
    t.expect("fifth addition in a later row", got == [0x40010001], str([hex(g) for g in got]))

    # Products that underflow to -0 keep p_lo = -0, so eight of them give -0
    got = q8_pool_one(1, [[1]] * 16, [0x80000001] * 16, [0x80000000] * 16, [0x3E80] * 16)
    t.expect("weighted rows of -0 products give -0", got == [0x80000000], str([hex(g) for g in got]))
    got = q8_pool_one(1, [[0]] * 8, [0xBF800000] * 8, [0x80000000] * 8, [0x3F80] * 8)
    t.expect("exact -0 products give +0", got == [0], str([hex(g) for g in got]))

    # Sum mode takes no fifth addition and no p_lo
    got = q8_pool_one(0, [[1], [1]], [0x3F800001, 0xBF810001], [0, 0], [0, 0])
    t.expect("sum mode takes x as it is", got == [0xBC000000], str([hex(g) for g in got]))


# Dump reader and comparison

def write_dump(path, jobs, corrupt=None, truncate=False):
    lines = ["test selftest seed 1", "version 3 1 16 40 32"]
    rows_done = set()
    for j, (mode, fmt, bags) in enumerate(jobs):
        lines.append(f"job 0 {j} 3 1 {mode} {fmt} {len(bags)} 000 ffffffff")
        for b, (entries, table_rows) in enumerate(bags):
            for row, _ in entries:
                if row < 40 and row not in rows_done:
                    rows_done.add(row)
                    lines.append(f"row 3 1 {row} " + " ".join(f"{w:04x}" for w in table_rows[row]))
            poisoned = any(row >= 40 for row, _ in entries)
            lines.append(f"bag 0 {j} {b} 1 {int(poisoned)} {len(entries)} "
                         + " ".join(f"{row} {w:04x}" for row, w in entries))
            if poisoned:
                words = [CANON] * 16
            else:
                words = ref_pool(mode, [table_rows[r] for r, _ in entries], [w for _, w in entries]) or [0] * 16
            if fmt == 1:
                words = [ref_bf16(u) for u in words]
            width = 8 if fmt == 0 else 4
            if corrupt == (j, b):
                words = list(words)
                words[5] ^= 1
            text = " ".join(f"{w:0{width}x}" for w in words)
            lines.append(f"out 0 {j} {b} {text}")
            lines.append(f"model 0 {j} {b} {text}")
    body = "\n".join(lines) + "\n"
    if truncate:
        body = body[:-9]
    with open(path, "w", encoding="ascii") as handle:
        handle.write(body)


def run_replay(paths):
    cmd = [sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "ion_replay.py")]
    result = subprocess.run(cmd + paths, capture_output=True, text=True)
    return result.returncode, result.stdout


def check_reader(t, pat, out_dir):
    os.makedirs(out_dir, exist_ok=True)
    table_rows, _ = random_bag(pat, 40, 16, 0.01)
    jobs = []
    for mode in range(3):
        for fmt in range(2):
            bags = []
            for n in (0, 1, 5, 8, 9, 30):
                entries = [(pat.rng.randrange(40), pat.bf16()) for _ in range(n)]
                bags.append((entries, table_rows))
            bags.append(([(3, 0x3F80), (41, 0x3F80)], table_rows))
            jobs.append((mode, fmt, bags))

    good = os.path.join(out_dir, "good.dump")
    write_dump(good, jobs)
    code, text = run_replay([good])
    t.expect("replay of a matching dump passes", code == 0 and "42 passed, 0 failed" in text,
             text[-400:])

    bad = os.path.join(out_dir, "corrupt.dump")
    write_dump(bad, jobs, corrupt=(4, 3))
    code, text = run_replay([bad])
    t.expect("replay of a dump with one flipped bit fails", code != 0 and "41 passed, 1 failed" in text,
             text[-400:])

    cut = os.path.join(out_dir, "truncated.dump")
    write_dump(cut, jobs, truncate=True)
    code, text = run_replay([cut])
    t.expect("replay of a truncated dump fails", code != 0, text[-400:])

    empty = os.path.join(out_dir, "empty.dump")
    open(empty, "w").close()
    code, text = run_replay([empty])
    t.expect("replay of an empty dump fails", code != 0, text[-400:])

    header = os.path.join(out_dir, "header.dump")
    with open(header, "w", encoding="ascii") as handle:
        handle.write("test selftest seed 1\nversion 3 1 16 40 32\n")
    code, text = run_replay([header])
    t.expect("replay of a dump without bags fails", code != 0, text[-400:])

    # Tables made again after a reset reuse their numbers
    rows_a = [[pat.bf16() for _ in range(16)] for _ in range(4)]
    rows_b = [[pat.bf16() for _ in range(16)] for _ in range(4)]
    long_bag = " ".join(f"{i % 4} 3f80" for i in range(4097))
    text = ["test selftest seed 1"]
    for epoch, rows in enumerate((rows_a, rows_b)):
        if epoch:
            text.append("reset")
        text.append("version 3 1 16 4 32")
        text += [f"row 3 1 {r} " + " ".join(f"{w:04x}" for w in rows[r]) for r in range(4)]
        words = " ".join(f"{w:08x}" for w in ref_pool(0, [rows[2], rows[0], rows[3]], [0x3F80] * 3))
        text += ["job 0 0 3 1 0 0 3 002 00000001", "bag 0 0 0 1 0 3 2 3f80 0 3f80 3 3f80",
                 f"out 0 0 0 {words}", f"model 0 0 0 {words}",
                 "bag 0 0 1 1 1 0", "length 0 0 1 4097",
                 "out 0 0 1 " + " ".join(["7fc00000"] * 16), "model 0 0 1 " + " ".join(["7fc00000"] * 16),
                 f"bag 0 0 2 1 0 4097 {long_bag}",
                 "out 0 0 2 " + " ".join(["7fc00000"] * 16), "model 0 0 2 " + " ".join(["7fc00000"] * 16)]
    marked = os.path.join(out_dir, "reset.dump")
    with open(marked, "w", encoding="ascii") as handle:
        handle.write("\n".join(text) + "\n")
    code, out = run_replay([marked])
    t.expect("replay across a marked reset and of bags over 4,096 rows passes",
             code == 0 and "6 passed, 0 failed" in out, out[-400:])
    unmarked = os.path.join(out_dir, "unmarked.dump")
    with open(unmarked, "w", encoding="ascii") as handle:
        handle.write("\n".join(line for line in text if line != "reset") + "\n")
    code, out = run_replay([unmarked])
    t.expect("replay of rows that change without a reset line fails", code != 0, out[-400:])
    stale = os.path.join(out_dir, "stale.dump")
    second = len(text) // 2 + 1
    with open(stale, "w", encoding="ascii") as handle:
        handle.write("\n".join(line for k, line in enumerate(text)
                               if line != "reset" and not (k > second and line.startswith("row"))) + "\n")
    code, out = run_replay([stale])
    t.expect("replay of outputs from rows that were not dumped again fails", code != 0, out[-400:])

    code, text = run_replay([os.path.join(out_dir, "missing.dump")])
    t.expect("replay of a missing dump fails", code != 0, text[-400:])

    check_q8_reader(t, pat, out_dir)


def write_q8_dump(path, pat, change=None):
    """A dump with a bf16 table (six-field version line) and a Q8 table, D = 16."""
    bf_rows, _ = random_bag(pat, 6, 16, 0.0)
    q_codes, _, _, _ = random_q8_bag(pat, 6, 16)

    # Ordinary scales and zero points, so that every bias shows in the results
    q_scale = [(pat.rng.randint(118, 130) << 23) | pat.rng.getrandbits(23) for _ in range(6)]
    q_bias = [ref_mul(s ^ 0x80000000, u32(sf.ui32_to_f32(sf.UInt32.from_int(pat.rng.randint(1, 254)))))
              for s in q_scale]
    lines = ["test selftest seed 1", "version 3 1 16 6 32 0", "version 4 1 16 6 32 1"]
    lines += [f"row 3 1 {r} " + " ".join(f"{w:04x}" for w in bf_rows[r]) for r in range(6)]
    for r in range(6):
        lines.append(f"qrow 4 1 {r} {q_scale[r]:08x} {q_bias[r]:08x} "
                     + " ".join(f"{q:02x}" for q in q_codes[r]))
    xs = [[ref_dequant(q, q_scale[r], q_bias[r]) for q in q_codes[r]] for r in range(6)]
    job = 0
    for table in (3, 4):
        for mode in range(3):
            bags = [[(r % 6, pat.bf16()) for r in range(k, k + n)] for k, n in ((0, 1), (2, 5), (1, 9))]
            lines.append(f"job 0 {job} {table} 1 {mode} 0 {len(bags)} 000 ffffffff")
            for b, entries in enumerate(bags):
                lines.append(f"bag 0 {job} {b} 1 0 {len(entries)} "
                             + " ".join(f"{row} {w:04x}" for row, w in entries))
                weights = [w for _, w in entries]
                if table == 3:
                    words = ref_pool(mode, [bf_rows[r] for r, _ in entries], weights)
                else:
                    words = ref_pool_q8(mode, [xs[r] for r, _ in entries], weights)
                text = " ".join(f"{w:08x}" for w in words)
                lines.append(f"out 0 {job} {b} {text}")
                lines.append(f"model 0 {job} {b} {text}")
            job += 1
    if change is not None:
        lines = change(lines)
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def check_q8_reader(t, pat, out_dir):
    state = pat.rng.getstate()

    def make(name, change=None):
        pat.rng.setstate(state)
        path = os.path.join(out_dir, name)
        write_q8_dump(path, pat, change)
        return run_replay([path])

    code, text = make("q8.dump")
    t.expect("replay of a dump with a Q8 table passes",
             code == 0 and "18 passed, 0 failed" in text and "9 of the compared bags from Q8 tables" in text,
             text[-400:])

    def flip_code(lines):
        k = next(i for i, line in enumerate(lines) if line.startswith("qrow 4 1 2 "))
        fields = lines[k].split()
        fields[6 + 5] = f"{int(fields[6 + 5], 16) ^ 1:02x}"
        lines[k] = " ".join(fields)
        return lines
    code, text = make("q8-code.dump", flip_code)
    t.expect("replay of a dump with one changed code fails", code != 0 and " 0 failed" not in text, text[-400:])

    def flip_bias(lines):
        k = next(i for i, line in enumerate(lines) if line.startswith("qrow 4 1 1 "))
        fields = lines[k].split()
        fields[5] = f"{int(fields[5], 16) ^ 0x00400000:08x}"
        lines[k] = " ".join(fields)
        return lines
    code, text = make("q8-bias.dump", flip_bias)
    t.expect("replay of a dump with one changed bias fails", code != 0 and " 0 failed" not in text, text[-400:])

    def short_row(lines):
        k = next(i for i, line in enumerate(lines) if line.startswith("qrow"))
        lines[k] = lines[k].rsplit(" ", 1)[0]
        return lines
    code, text = make("q8-short.dump", short_row)
    t.expect("replay of a qrow with too few codes fails", code != 0, text[-400:])

    def wide_scale(lines):
        k = next(i for i, line in enumerate(lines) if line.startswith("qrow"))
        fields = lines[k].split()
        fields[4] = fields[4][1:]
        lines[k] = " ".join(fields)
        return lines
    code, text = make("q8-scale.dump", wide_scale)
    t.expect("replay of a scale of 7 hex digits fails", code != 0, text[-400:])

    def as_bf16(lines):
        return [line.replace("version 4 1 16 6 32 1", "version 4 1 16 6 32") for line in lines]
    code, text = make("q8-format.dump", as_bf16)
    t.expect("replay of qrow lines for a bf16 version fails", code != 0, text[-400:])

    def row_in_q8(lines):
        k = next(i for i, line in enumerate(lines) if line.startswith("row 3 1 0 "))
        lines.insert(k, lines[k].replace("row 3 1 0 ", "row 4 1 0 "))
        return lines
    code, text = make("q8-row.dump", row_in_q8)
    t.expect("replay of a row line for a Q8 version fails", code != 0, text[-400:])

    def bad_format(lines):
        return [line.replace("version 4 1 16 6 32 1", "version 4 1 16 6 32 2") for line in lines]
    code, text = make("q8-unknown.dump", bad_format)
    t.expect("replay of an unknown table format fails", code != 0, text[-400:])


def main():
    parser = argparse.ArgumentParser(description="Check the replay arithmetic against SoftFloat")
    parser.add_argument("--out", default="build/py", help="folder for scratch dumps")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000, help="random cases per step")
    args = parser.parse_args()

    rp.check_float_environment()
    if sf.get_rounding_mode() != sf.RoundingMode.NEAR_EVEN:
        print("FAIL SoftFloat is not rounding to nearest even")
        print("0 passed, 1 failed")
        return 1
    pat = Patterns(args.seed)
    t = Tally()
    print(f"self-test: seed {args.seed}, {args.count} random cases per step")
    check_primitives(t, pat, args.count)
    check_widen(t)
    check_bf16_rounding(t, pat, args.count)
    check_kahan(t, pat, args.count)
    check_node(t, pat, args.count)
    check_bags(t, pat, 600)
    check_directed(t)
    check_q8_steps(t, pat, args.count)
    check_q8_bags(t, pat, 600)
    check_q8_directed(t)
    check_reader(t, pat, os.path.join(args.out, "selftest"))
    print(f"{t.passed} passed, {t.failed} failed")
    return 0 if t.failed == 0 and t.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
