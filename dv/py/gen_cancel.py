# Cancelling bags for the error bound

import argparse
import math
import os
import sys

import numpy as np

import ion_replay as rp

PARTIALS = rp.PARTIALS
ONE_BF16 = 0x3F80

# Blocks of rows that cancel as a whole; a bag takes one block in some order
SUM_BLOCKS = [4096, 4096, 4095, 1000, 257, 17, 9]
WEIGHTED_BLOCKS = [4096, 4096, 4093, 1000, 64, 9]
ROUNDING_BAGS = [(16, 24), (32, 8)]

# Q8 blocks: rows that cancel in pairs, near-opposite offsets, and ordinary rows around a zero point
Q8_SUM_BLOCKS = [4096, 4095, 1000, 64, 17, 9]
Q8_WEIGHTED_BLOCKS = [4096, 4093, 1000, 64, 9]
Q8_ORDINARY_BLOCKS = [4096, 1000, 33]
Q8_TINY_BLOCKS = [4096, 257, 9]

# A shorter set for simulation: one full-size block per mode, read in two orders
SHORT_SUM_BLOCKS = [4096, 1000, 17, 9]
SHORT_WEIGHTED_BLOCKS = [4096, 64, 9]
SHORT_ROUNDING_BAGS = [(16, 8)]
SHORT_Q8_SUM_BLOCKS = [4096, 17, 9]
SHORT_Q8_WEIGHTED_BLOCKS = [4096, 64, 9]
SHORT_Q8_ORDINARY_BLOCKS = [1000]
SHORT_Q8_TINY_BLOCKS = [257]

SIGN32 = 0x80000000


def bf16_value(h):
    return float(rp.wide(np.array([h], dtype=np.uint16))[0])


def bf16_bits(v):
    # Exact float64 to bf16; the caller makes sure no rounding is needed
    f = np.array([v], dtype=np.float32)
    if float(f[0]) != v:
        return None
    u = int(f.view(np.uint32)[0])
    if u & 0xFFFF:
        return None
    return u >> 16


def truncate_bf16(v):
    u = int(np.array([v], dtype=np.float32).view(np.uint32)[0])
    return (u >> 16) & 0xFFFF


class Generator:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)

    def bf16(self, exp_lo, exp_hi, size=None):
        rng = self.rng
        sign = rng.integers(0, 2, size=size)
        exponent = rng.integers(exp_lo, exp_hi + 1, size=size)
        mantissa = rng.integers(0, 128, size=size)
        return ((sign << 15) | (exponent << 7) | mantissa).astype(np.uint16)

    def big_range(self):
        lo = int(self.rng.integers(127, 150))
        return lo, lo + int(self.rng.integers(0, 30))

    def residues(self, count, big_lo):
        gap = int(self.rng.integers(8, 60))
        lo = max(1, big_lo - gap - 6)
        return list(self.bf16(lo, big_lo - gap, count)) if count else []

    def residue_count(self, n):
        if self.rng.random() < 0.1:
            return 0
        return int(self.rng.integers(1, max(2, n // 48)))

    # Column styles for sum mode; each returns n bf16 words in row order

    def pairs(self, n, same_partial):
        lo, hi = self.big_range()
        res = self.residue_count(n)
        count = (n - res) // 2
        big = self.bf16(lo, hi, count)
        column = np.zeros(n, dtype=np.uint16)
        if same_partial:
            first, second, rest = self.partial_slots(n, count)
        else:
            order = self.rng.permutation(n)
            first, second, rest = order[:count], order[count:2 * count], order[2 * count:]
        big = big[:len(first)]
        column[first] = big
        column[second] = big ^ 0x8000
        fill = self.residues(len(rest), lo)
        column[rest] = fill
        return column

    def partial_slots(self, n, count):
        # Put both members of a pair in the same partial, so Kahan sees them
        classes = [list(self.rng.permutation(np.arange(k, n, PARTIALS))) for k in range(PARTIALS)]
        first, second = [], []
        while len(first) < count:
            open_classes = [k for k in range(PARTIALS) if len(classes[k]) >= 2]
            if not open_classes:
                break
            k = open_classes[int(self.rng.integers(0, len(open_classes)))]
            first.append(classes[k].pop())
            second.append(classes[k].pop())
        rest = [slot for k in range(PARTIALS) for slot in classes[k]]
        return np.array(first, dtype=int), np.array(second, dtype=int), np.array(rest, dtype=int)

    def splits(self, n):
        # Groups of four that sum to exactly zero across nearby exponents
        lo, hi = self.big_range()
        res = self.residue_count(n)
        groups = (n - res) // 4
        values = []
        while len(values) < 4 * groups:
            big = int(self.bf16(lo, hi))
            whole = bf16_value(big)
            part = truncate_bf16(whole * float(self.rng.uniform(0.3, 0.95)))
            rest = whole - bf16_value(part)
            high = truncate_bf16(rest)
            low = bf16_bits(rest - bf16_value(high))
            if low is None:
                continue
            values += [big, part ^ 0x8000, high ^ 0x8000, low ^ 0x8000]
        values += self.residues(n - len(values), lo)
        column = np.array(values, dtype=np.uint16)
        return column[self.rng.permutation(n)]

    def spread(self, n):
        # Random signs over sixty binades, with no built-in cancellation
        return self.bf16(90, 150, n)

    def sum_block(self, n, dim):
        block = np.zeros((n, dim), dtype=np.uint16)
        styles = ["pairs", "partial", "splits", "spread"]
        weights = [0.4, 0.25, 0.3, 0.05]
        for e in range(dim):
            style = styles[int(self.rng.choice(len(styles), p=weights))]
            if style == "pairs":
                block[:, e] = self.pairs(n, False)
            elif style == "partial":
                block[:, e] = self.pairs(n, True)
            elif style == "splits":
                block[:, e] = self.splits(n)
            else:
                block[:, e] = self.spread(n)
        return block

    def weighted_block(self, n, dim):
        # Row pairs whose products are exact opposites: x' = -x * 2^k, w' = w * 2^-k
        lo = self.rng.integers(127, 150, size=dim)
        span = self.rng.integers(0, 30, size=dim)
        res = self.residue_count(n)
        count = (n - res) // 2
        rows = np.zeros((n, dim), dtype=np.uint16)
        weights = np.full(n, ONE_BF16, dtype=np.uint16)
        order = self.rng.permutation(n)
        first, second, rest = order[:count], order[count:2 * count], order[2 * count:]

        # Draw each element's exponent inside its column's range
        exponent = lo + (self.rng.random((count, dim)) * (span + 1)).astype(np.int64)
        sign = self.rng.integers(0, 2, (count, dim))
        mantissa = self.rng.integers(0, 128, (count, dim))
        x = (sign << 15) | (exponent << 7) | mantissa
        w = self.bf16(122, 132, count).astype(np.int64)
        k = self.rng.integers(-4, 5, count)
        rows[first] = x.astype(np.uint16)
        weights[first] = w.astype(np.uint16)
        rows[second] = ((x + (k[:, None] << 7)) ^ 0x8000).astype(np.uint16)
        weights[second] = (w - (k << 7)).astype(np.uint16)

        # Fill the rest with small residue rows
        gap = self.rng.integers(8, 40, (len(rest), 1))
        top = lo[None, :] - gap
        exponent = top - self.rng.integers(0, 5, (len(rest), dim))
        sign = self.rng.integers(0, 2, (len(rest), dim))
        mantissa = self.rng.integers(0, 128, (len(rest), dim))
        rows[rest] = ((sign << 15) | (exponent << 7) | mantissa).astype(np.uint16)
        weights[rest] = self.bf16(122, 132, len(rest))
        return rows, weights

    def rounding_block(self, bags, length, dim):
        # Eight large rows, then rows near half an ulp of them, so every partial rounds hard
        block = np.zeros((bags * length, dim), dtype=np.uint16)
        for b in range(bags):
            rows = block[b * length:(b + 1) * length]
            sign = self.rng.integers(0, 2, (PARTIALS, dim))
            exponent = 127 + self.rng.integers(0, 3, (PARTIALS, dim))
            mantissa = np.where(self.rng.random((PARTIALS, dim)) < 0.5, 0,
                                self.rng.integers(0, 128, (PARTIALS, dim)))
            rows[:PARTIALS] = (sign << 15) | (exponent << 7) | mantissa
            for r in range(PARTIALS, length):
                small = exponent[r % PARTIALS] - 24 + self.rng.integers(-1, 1, dim)
                rows[r] = (self.rng.integers(0, 2, dim) << 15) | (small << 7) | self.rng.integers(0, 4, dim)
        return block

    # Q8 rows; each block returns codes (n, D), scale and bias bits (n,) and weights (n,)

    def q8_scale(self, exp_lo, exp_hi, size):
        exponent = self.rng.integers(exp_lo, exp_hi + 1, size=size).astype(np.int64)
        mantissa = self.rng.integers(0, 1 << 23, size=size).astype(np.int64)
        return ((exponent << 23) | mantissa).astype(np.uint32)

    def q8_zero_bias(self, scale, zero_point):
        # Bias near -scale * zero point, some exactly the rounded product, others nudged
        size = len(scale)
        jitter = np.where(self.rng.random(size) < 0.3, 0.0, self.rng.uniform(-2.0 ** -8, 2.0 ** -8, size))
        value = -rp.from_bits(scale).astype(np.float64) * zero_point * (1.0 + jitter)
        return rp.bits(value.astype(np.float32)).astype(np.uint32)

    def weights_bf16(self, size):
        return self.bf16(122, 132, size).astype(np.uint16)

    def pair_slots(self, n, count):
        # Half of the pairs in one partial, so Kahan sees them, the rest anywhere
        first, second, rest = self.partial_slots(n, count // 2)
        rest = self.rng.permutation(rest)
        more = count - len(first)
        first = np.concatenate([first, rest[:more]]).astype(int)
        second = np.concatenate([second, rest[more:2 * more]]).astype(int)
        return first, second, rest[2 * more:]

    def q8_cancel_block(self, n, dim, weighted):
        codes = np.zeros((n, dim), dtype=np.uint8)
        scale = np.zeros(n, dtype=np.uint32)
        bias = np.zeros(n, dtype=np.uint32)
        weights = np.full(n, ONE_BF16, dtype=np.uint16)
        res = self.residue_count(n)
        pairs = (n - res) // 2
        first, second, rest = self.pair_slots(n, pairs)
        exact = pairs // 2
        top = int(self.rng.integers(112, 128))

        # Exact pairs: the partner negates scale and bias and scales them by 2^k, its weight by 2^-k
        a, b = first[:exact], second[:exact]
        s = self.q8_scale(top, top + 6, exact)
        z = self.rng.integers(0, 256, exact)
        bias_a = self.q8_zero_bias(s, z)
        k = self.rng.integers(-4, 5, exact) if weighted else np.zeros(exact, dtype=np.int64)
        shift = (k.astype(np.int64) << 23)
        codes[a] = self.rng.integers(0, 256, (exact, dim))
        codes[b] = codes[a]
        scale[a] = s
        scale[b] = ((s.astype(np.int64) + shift) ^ SIGN32).astype(np.uint32)
        bias[a] = bias_a
        zero = (bias_a & 0x7FFFFFFF) == 0
        bias[b] = np.where(zero, bias_a ^ SIGN32, (bias_a.astype(np.int64) + shift) ^ SIGN32).astype(np.uint32)
        if weighted:
            w = self.weights_bf16(exact).astype(np.int64)
            weights[a] = w.astype(np.uint16)
            weights[b] = (w - (k << 7)).astype(np.uint16)

        # Offset pairs: opposite large biases, small scales of either sign, one weight for both
        a, b = first[exact:], second[exact:]
        m = len(a)
        big = self.q8_scale(top, top + 8, m) | (self.rng.integers(0, 2, m).astype(np.uint32) << 31)
        gap = self.rng.integers(8, 21, m)
        for rows_at in (a, b):
            small = self.q8_scale(0, 0, m) | ((top - gap).astype(np.uint32) << 23)
            scale[rows_at] = small | (self.rng.integers(0, 2, m).astype(np.uint32) << 31)
            codes[rows_at] = self.rng.integers(0, 256, (m, dim))
        bias[a] = big
        bias[b] = big ^ SIGN32
        if weighted:
            w = self.weights_bf16(m)
            weights[a] = w
            weights[b] = w

        # Residue rows, well below the pairs
        r = len(rest)
        gap = int(self.rng.integers(8, 40))
        s = self.q8_scale(top - gap - 4, top - gap, r)
        scale[rest] = s
        bias[rest] = self.q8_zero_bias(s, self.rng.integers(0, 256, r))
        codes[rest] = self.rng.integers(0, 256, (r, dim))
        if weighted:
            weights[rest] = self.weights_bf16(r)
        return codes, scale, bias, weights

    def q8_tiny_block(self, n, dim):
        # Exact pairs and residues whose products lie near 2^-117 and below, where p_lo can round
        codes = self.rng.integers(0, 256, (n, dim)).astype(np.uint8)
        weights = self.weights_bf16(n)
        res = self.residue_count(n)
        pairs = (n - res) // 2
        a, b, rest = self.pair_slots(n, pairs)
        scale = np.zeros(n, dtype=np.uint32)
        bias = np.zeros(n, dtype=np.uint32)

        # Scale exponents of 2^-119 to 2^-113 keep every pair member normal after a shift of 2^k
        s = self.q8_scale(8, 14, pairs)
        bias_a = self.q8_zero_bias(s, self.rng.integers(1, 256, pairs))
        k = self.rng.integers(-4, 5, pairs).astype(np.int64)
        codes[b] = codes[a]
        scale[a] = s
        bias[a] = bias_a
        scale[b] = ((s.astype(np.int64) + (k << 23)) ^ SIGN32).astype(np.uint32)
        bias[b] = ((bias_a.astype(np.int64) + (k << 23)) ^ SIGN32).astype(np.uint32)
        weights[b] = (weights[a].astype(np.int64) - (k << 7)).astype(np.uint16)

        # Residues two to eight binades lower
        s = self.q8_scale(1, 6, len(rest))
        scale[rest] = s
        bias[rest] = self.q8_zero_bias(s, self.rng.integers(1, 256, len(rest)))
        return codes, scale, bias, weights

    def q8_ordinary_block(self, n, dim):
        # Rows quantized around a zero point, with no built-in cancellation between rows
        top = int(self.rng.integers(112, 128))
        s = self.q8_scale(top, top + 3, n)
        z = self.rng.integers(108, 149, n)
        codes = np.clip(self.rng.normal(128, 40, (n, dim)), 0, 255).astype(np.uint8)
        return codes, s, self.q8_zero_bias(s, z), self.weights_bf16(n)

    def orders(self, n, count):
        # Row order first as stored, then shuffled, then shuffled within each partial
        result = [np.arange(n)]
        for _ in range(count - 1):
            if len(result) % 2:
                result.append(self.rng.permutation(n))
            else:
                order = np.arange(n)
                for k in range(PARTIALS):
                    order[k::PARTIALS] = self.rng.permutation(order[k::PARTIALS])
                result.append(order)
        return result


def check_block(rows, weights, mode):
    # The generator's own check: every product is normal or zero and the sum is small
    prod = rp.products(mode, rows, weights)
    u = rp.bits(prod) & rp.MAGNITUDE_MASK
    exponent = u >> 23
    if not (((u == 0) | ((exponent != 0) & (exponent != 0xFF))).all()):
        raise RuntimeError("a product is subnormal or not finite")
    cancelling = 0
    for e in range(prod.shape[1]):
        values = prod[:, e].astype(np.float64).tolist()
        absolute = math.fsum(abs(v) for v in values)
        if absolute > 0 and abs(math.fsum(values)) < 1e-3 * absolute:
            cancelling += 1
    return cancelling


def check_q8_block(codes, scale, bias, weights, mode, tiny=False):
    # Every product is finite and, unless the block is meant to be tiny, normal or zero;
    # count the columns that cancel and the products below 2^-117
    rows = rp.Q8Rows(codes, scale, bias)
    trace = {}
    rp.pool_bag(mode, rows, weights, trace)
    p = trace["products"]
    u = rp.bits(p) & rp.MAGNITUDE_MASK
    exponent = u >> 23
    if not (exponent != 0xFF).all():
        raise RuntimeError("a Q8 product is not finite")
    if not tiny and not (((u == 0) | (exponent != 0)).all()):
        raise RuntimeError("a Q8 product is subnormal")
    low = int(((u != 0) & (u < (10 << 23))).sum())
    if tiny:
        print(f"gen_cancel: {low} of {u.size} products below 2^-117")
    cancelling = 0
    for e in range(p.shape[1]):
        values = trace["exact"][:, e].tolist()
        absolute = math.fsum(abs(v) for v in values)
        if absolute > 0 and abs(math.fsum(values)) < 1e-3 * absolute:
            cancelling += 1
    return cancelling


class Q8Table:
    def __init__(self, number, dim):
        self.number = number
        self.dim = dim
        self.codes = []
        self.scale = []
        self.bias = []
        self.count = 0

    def add(self, codes, scale, bias):
        first = self.count
        self.codes.append(codes)
        self.scale.append(scale)
        self.bias.append(bias)
        self.count += len(scale)
        return first

    def lines(self):
        # The stride is the least multiple of 32 bytes that holds the codes, scale and bias
        stride = (self.dim + 8 + 31) // 32 * 32
        out = [f"version {self.number} 1 {self.dim} {self.count} {stride} {rp.TABLE_Q8}"]
        codes = np.concatenate(self.codes)
        scale = np.concatenate(self.scale)
        bias = np.concatenate(self.bias)
        for r in range(self.count):
            out.append(f"qrow {self.number} 1 {r} {int(scale[r]):08x} {int(bias[r]):08x} "
                       + " ".join(f"{int(q):02x}" for q in codes[r]))
        return out


def q8_jobs(gen, args, full_orders):
    """Q8 tables and their jobs as (table, mode, bags)."""
    sum_blocks = SHORT_Q8_SUM_BLOCKS if args.short else Q8_SUM_BLOCKS
    weighted_blocks = SHORT_Q8_WEIGHTED_BLOCKS if args.short else Q8_WEIGHTED_BLOCKS
    ordinary_blocks = SHORT_Q8_ORDINARY_BLOCKS if args.short else Q8_ORDINARY_BLOCKS
    tables = []
    jobs = []

    # Build the Q8 sum-mode table
    table = Q8Table(args.q8_sum_table, args.q8_sum_dim)
    bags = []
    for n in sum_blocks:
        codes, scale, bias, _ = gen.q8_cancel_block(n, table.dim, False)
        ones = np.full(n, ONE_BF16, dtype=np.uint16)
        cancelling = check_q8_block(codes, scale, bias, ones, rp.MODE_SUM)
        print(f"gen_cancel: Q8 sum block of {n} rows, {cancelling} of {table.dim} columns cancel")
        first = table.add(codes, scale, bias)
        for order in gen.orders(n, full_orders if n == rp.MAX_BAG_ROWS else 2):
            bags.append([(first + int(i), ONE_BF16) for i in order])
    tables.append(table)
    jobs.append((table.number, rp.MODE_SUM, bags))

    # Weight the same bags with one weight per bag, which keeps the pairs cancelling
    weighted = []
    for bag in bags[:6]:
        w = int(gen.weights_bf16(1)[0])
        weighted.append([(row, w) for row, _ in bag])
    jobs.append((table.number, rp.MODE_WEIGHTED, weighted))
    jobs.append((table.number, rp.MODE_MAX, bags[-2:]))

    # Build the Q8 weighted table
    table = Q8Table(args.q8_weighted_table, args.q8_weighted_dim)
    bags = []
    for n in weighted_blocks:
        codes, scale, bias, weights = gen.q8_cancel_block(n, table.dim, True)
        cancelling = check_q8_block(codes, scale, bias, weights, rp.MODE_WEIGHTED)
        print(f"gen_cancel: Q8 weighted block of {n} rows, {cancelling} of {table.dim} columns cancel")
        first = table.add(codes, scale, bias)
        for order in gen.orders(n, full_orders if n == rp.MAX_BAG_ROWS else 2):
            bags.append([(first + int(i), int(weights[i])) for i in order])
    tables.append(table)
    jobs.append((table.number, rp.MODE_WEIGHTED, bags))

    # Build the table of ordinary rows, pooled in both modes
    table = Q8Table(args.q8_ordinary_table, args.q8_ordinary_dim)
    sum_bags = []
    weighted_bags = []
    for n in ordinary_blocks:
        codes, scale, bias, weights = gen.q8_ordinary_block(n, table.dim)
        cancelling = check_q8_block(codes, scale, bias, weights, rp.MODE_WEIGHTED)
        print(f"gen_cancel: Q8 block of {n} ordinary rows, {cancelling} of {table.dim} columns cancel weighted")
        first = table.add(codes, scale, bias)
        for order in gen.orders(n, 2):
            sum_bags.append([(first + int(i), ONE_BF16) for i in order])
            weighted_bags.append([(first + int(i), int(weights[i])) for i in order])
    tables.append(table)
    jobs.append((table.number, rp.MODE_SUM, sum_bags))
    jobs.append((table.number, rp.MODE_WEIGHTED, weighted_bags))

    # Build the table of tiny rows, weighted
    table = Q8Table(args.q8_tiny_table, args.q8_tiny_dim)
    bags = []
    for n in (SHORT_Q8_TINY_BLOCKS if args.short else Q8_TINY_BLOCKS):
        codes, scale, bias, weights = gen.q8_tiny_block(n, table.dim)
        cancelling = check_q8_block(codes, scale, bias, weights, rp.MODE_WEIGHTED, tiny=True)
        print(f"gen_cancel: Q8 block of {n} tiny rows, {cancelling} of {table.dim} columns cancel")
        first = table.add(codes, scale, bias)
        for order in gen.orders(n, 2):
            bags.append([(first + int(i), int(weights[i])) for i in order])
    tables.append(table)
    jobs.append((table.number, rp.MODE_WEIGHTED, bags))
    return tables, jobs


def main():
    parser = argparse.ArgumentParser(description="Write a stimulus of cancelling bags")
    parser.add_argument("--out", required=True, help="stimulus file to write")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sum-table", type=int, default=20)
    parser.add_argument("--weighted-table", type=int, default=21)
    parser.add_argument("--sum-dim", type=int, default=64)
    parser.add_argument("--weighted-dim", type=int, default=128)
    parser.add_argument("--q8-sum-table", type=int, default=22)
    parser.add_argument("--q8-weighted-table", type=int, default=23)
    parser.add_argument("--q8-ordinary-table", type=int, default=24)
    parser.add_argument("--q8-tiny-table", type=int, default=25)
    parser.add_argument("--q8-sum-dim", type=int, default=80)
    parser.add_argument("--q8-tiny-dim", type=int, default=96)
    parser.add_argument("--q8-weighted-dim", type=int, default=144)
    parser.add_argument("--q8-ordinary-dim", type=int, default=64)
    parser.add_argument("--bf16-only", action="store_true", help="leave out the Q8 tables, for build S")
    parser.add_argument("--short", action="store_true", help="write the shorter set for simulation")
    args = parser.parse_args()
    sum_blocks = SHORT_SUM_BLOCKS if args.short else SUM_BLOCKS
    weighted_blocks = SHORT_WEIGHTED_BLOCKS if args.short else WEIGHTED_BLOCKS
    rounding_bags = SHORT_ROUNDING_BAGS if args.short else ROUNDING_BAGS
    full_orders = 2 if args.short else 4

    gen = Generator(args.seed)
    lines = [f"test cancel seed {args.seed}"]
    jobs = []

    # Build the sum-mode table block by block
    sum_rows = []
    sum_bags = []
    first = 0
    for n in sum_blocks:
        block = gen.sum_block(n, args.sum_dim)
        cancelling = check_block(block, np.full(n, ONE_BF16, dtype=np.uint16), rp.MODE_SUM)
        print(f"gen_cancel: sum block of {n} rows, {cancelling} of {args.sum_dim} columns cancel")
        sum_rows.append(block)
        for order in gen.orders(n, full_orders if n == rp.MAX_BAG_ROWS else 2):
            sum_bags.append([(first + int(i), ONE_BF16) for i in order])
        first += n

    # Add short bags that round hard in every partial
    for length, count in rounding_bags:
        block = gen.rounding_block(count, length, args.sum_dim)
        check_block(block, np.full(len(block), ONE_BF16, dtype=np.uint16), rp.MODE_SUM)
        sum_rows.append(block)
        for b in range(count):
            sum_bags.append([(first + b * length + i, ONE_BF16) for i in range(length)])
        first += len(block)
        print(f"gen_cancel: {count} rounding bags of {length} rows")
    sum_rows = np.concatenate(sum_rows)

    # Build the weighted table
    weighted_rows = []
    weighted_bags = []
    first = 0
    for n in weighted_blocks:
        rows, weights = gen.weighted_block(n, args.weighted_dim)
        cancelling = check_block(rows, weights, rp.MODE_WEIGHTED)
        print(f"gen_cancel: weighted block of {n} rows, {cancelling} of {args.weighted_dim} columns cancel")
        weighted_rows.append(rows)
        for order in gen.orders(n, full_orders if n == rp.MAX_BAG_ROWS else 2):
            weighted_bags.append([(first + int(i), int(weights[i])) for i in order])
        first += n
    weighted_rows = np.concatenate(weighted_rows)

    # Scale the sum-mode blocks by one power of two in weighted mode
    scaled_bags = [[(row, 0x3E00) for row, _ in bag] for bag in sum_bags[:6]]

    jobs.append((args.sum_table, rp.MODE_SUM, sum_bags))
    jobs.append((args.weighted_table, rp.MODE_WEIGHTED, weighted_bags))
    jobs.append((args.sum_table, rp.MODE_WEIGHTED, scaled_bags))

    # Add the Q8 tables and their jobs
    q8_tables = []
    if not args.bf16_only:
        q8_tables, more = q8_jobs(gen, args, full_orders)
        jobs += more

    # Write the file in the dump's own format, without outputs
    for table, rows in ((args.sum_table, sum_rows), (args.weighted_table, weighted_rows)):
        dim = rows.shape[1]
        lines.append(f"version {table} 1 {dim} {rows.shape[0]} {2 * dim}")
        for r in range(rows.shape[0]):
            lines.append(f"row {table} 1 {r} " + " ".join(f"{int(w):04x}" for w in rows[r]))
    for table in q8_tables:
        lines += table.lines()
    for index, (table, mode, bags) in enumerate(jobs):
        lines.append(f"job 0 {index} {table} 1 {mode} {rp.FMT_F32} {len(bags)} 000 ffffffff")
        for b, bag in enumerate(bags):
            pairs = " ".join(f"{row} {weight:04x}" for row, weight in bag)
            lines.append(f"bag 0 {index} {b} 1 0 {len(bag)} {pairs}")
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    total = sum(len(bags) for _, _, bags in jobs)
    q8_rows = sum(table.count for table in q8_tables)
    print(f"gen_cancel: wrote {args.out}: {len(jobs)} jobs, {total} bags, "
          f"{sum_rows.shape[0] + weighted_rows.shape[0] + q8_rows} table rows, {q8_rows} of them Q8")
    return 0


if __name__ == "__main__":
    sys.exit(main())
