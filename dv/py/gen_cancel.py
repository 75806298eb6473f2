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

# A shorter set for simulation: one full-size block per mode, read in two orders
SHORT_SUM_BLOCKS = [4096, 1000, 17, 9]
SHORT_WEIGHTED_BLOCKS = [4096, 64, 9]
SHORT_ROUNDING_BAGS = [(16, 8)]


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


def main():
    parser = argparse.ArgumentParser(description="Write a stimulus of cancelling bags")
    parser.add_argument("--out", required=True, help="stimulus file to write")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sum-table", type=int, default=20)
    parser.add_argument("--weighted-table", type=int, default=21)
    parser.add_argument("--sum-dim", type=int, default=64)
    parser.add_argument("--weighted-dim", type=int, default=128)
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

    # Write the file in the dump's own format, without outputs
    for table, rows in ((args.sum_table, sum_rows), (args.weighted_table, weighted_rows)):
        dim = rows.shape[1]
        lines.append(f"version {table} 1 {dim} {rows.shape[0]} {2 * dim}")
        for r in range(rows.shape[0]):
            lines.append(f"row {table} 1 {r} " + " ".join(f"{int(w):04x}" for w in rows[r]))
    for index, (table, mode, bags) in enumerate(jobs):
        lines.append(f"job 0 {index} {table} 1 {mode} {rp.FMT_F32} {len(bags)} 000 ffffffff")
        for b, bag in enumerate(bags):
            pairs = " ".join(f"{row} {weight:04x}" for row, weight in bag)
            lines.append(f"bag 0 {index} {b} 1 0 {len(bag)} {pairs}")
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    total = sum(len(bags) for _, _, bags in jobs)
    print(f"gen_cancel: wrote {args.out}: {len(jobs)} jobs, {total} bags, "
          f"{sum_rows.shape[0] + weighted_rows.shape[0]} table rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
