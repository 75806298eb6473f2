# Bit-exact replay of pooled outputs

import argparse
import sys

import ml_dtypes
import numpy as np

F32 = np.float32
BF16 = ml_dtypes.bfloat16

MODE_SUM = 0
MODE_WEIGHTED = 1
MODE_MAX = 2
FMT_F32 = 0
FMT_BF16 = 1

# Table formats
TABLE_BF16 = 0
TABLE_Q8 = 1

PARTIALS = 8
MAX_BAG_ROWS = 4096

CANON_NAN_BITS = 0x7FC00000
CANON_NAN_BF16 = 0x7FC0
SIGN_BIT = 0x80000000
MAGNITUDE_MASK = 0x7FFFFFFF

# Completion status bits the replay looks at
ST_ROW_READ_ERR = 1 << 3
ST_ABORTED = 1 << 7

ZERO = F32(0.0)
CANON_NAN = np.array([CANON_NAN_BITS], dtype=np.uint32).view(F32)[0]


class DumpError(Exception):
    pass


# Binary32 primitives

def bits(x):
    return np.asarray(x, dtype=F32).view(np.uint32)


def from_bits(u):
    return np.asarray(u, dtype=np.uint32).view(F32)


def _f32(x):
    if x.dtype != F32:
        raise TypeError(f"intermediate promoted to {x.dtype}")
    return x


def canon(x):
    x = _f32(np.asarray(x))
    return _f32(np.where(np.isnan(x), CANON_NAN, x))


def add(a, b):
    with np.errstate(all="ignore"):
        return canon(_f32(np.add(a, b)))


def sub(a, b):
    return add(a, np.negative(b))


def mul(a, b):
    with np.errstate(all="ignore"):
        return canon(_f32(np.multiply(a, b)))


def wide(h):
    return np.asarray(h, dtype=np.uint16).view(BF16).astype(F32)


def plus_zero(x):
    # Replace -0 by +0, leaving every other value as it is
    return _f32(np.where(bits(x) == SIGN_BIT, ZERO, x))


def opposite_infinities(a, b):
    return np.isinf(a) & np.isinf(b) & (np.signbit(a) != np.signbit(b))


def max_rule(s, p):
    both_zero = (s == 0) & (p == 0)
    mixed_zero = both_zero & (np.signbit(s) != np.signbit(p))
    out = np.where(p > s, p, s)
    out = np.where(mixed_zero, ZERO, out)
    out = np.where(np.isnan(s) | np.isnan(p), CANON_NAN, out)
    return _f32(out)


def to_bf16_bits(v):
    # Round to nearest even through ml_dtypes; NaN is written canonical
    v = np.asarray(v, dtype=F32)
    with np.errstate(all="ignore"):
        rounded = v.astype(BF16).view(np.uint16)
    return np.where(np.isnan(v), np.uint16(CANON_NAN_BF16), rounded).astype(np.uint16)


# Steps of the arithmetic

def products(mode, rows, weights):
    x = wide(rows)
    if mode == MODE_WEIGHTED:
        w = wide(weights).reshape(-1, 1)
        return mul(x, w)
    return canon(x)


def dequant(codes, scale, bias):
    """x = add(mul(scale, float(q)), bias) for codes (n, D) and per-row scale and bias bits."""
    q = np.asarray(codes, dtype=np.uint8).astype(F32)
    s = from_bits(np.asarray(scale, dtype=np.uint32)).reshape(-1, 1)
    b = from_bits(np.asarray(bias, dtype=np.uint32)).reshape(-1, 1)
    return add(mul(s, q), b)


def split_products(x, weights):
    """Return p_hi, p_lo and the exact w*x in float64 for Q8 rows in weighted-sum mode."""
    w = wide(weights).reshape(-1, 1)
    p_hi = mul(x, w)

    # A binary32 times a bf16 has at most 32 significant bits, so the float64
    # product and difference are exact and only the cast to binary32 rounds
    with np.errstate(all="ignore"):
        exact = x.astype(np.float64) * w.astype(np.float64)
        p_lo = (exact - p_hi.astype(np.float64)).astype(F32)
    p_lo = np.where(np.isfinite(p_hi), p_lo, ZERO)
    return p_hi, _f32(p_lo), exact


class Q8Rows:
    """Rows of a Q8 table: codes (n, D), binary32 scale and bias bits per row."""

    def __init__(self, codes, scale, bias):
        self.codes = np.asarray(codes, dtype=np.uint8)
        self.scale = np.asarray(scale, dtype=np.uint32)
        self.bias = np.asarray(bias, dtype=np.uint32)
        self.shape = self.codes.shape
        self.x = dequant(self.codes, self.scale, self.bias)


def kahan_step(s, c, p, overflow=None, p_lo=None):
    to_nan = np.isnan(s) | np.isnan(p) | opposite_infinities(s, p)
    keep = ~to_nan & np.isinf(s)
    take_p = ~to_nan & ~np.isinf(s) & np.isinf(p)

    # Run the finite path everywhere, then select
    y = add(p, c)
    t = add(s, y)
    t_inf = np.isinf(t)
    z = sub(t, s)
    c_fin = sub(y, z)

    # Q8 weighted rows take a fifth addition, of p_lo
    if p_lo is not None:
        c_fin = add(c_fin, p_lo)
    finite = ~(to_nan | keep | take_p)
    if overflow is not None:
        overflow |= finite & t_inf

    s_new = np.where(take_p, p, t)
    s_new = np.where(keep, s, s_new)
    s_new = np.where(to_nan, CANON_NAN, s_new)
    c_new = np.where(t_inf, ZERO, c_fin)
    c_new = np.where(keep, c, c_new)
    c_new = np.where(to_nan | take_p, ZERO, c_new)
    return _f32(s_new), _f32(c_new)


def max_step(s, p):
    return max_rule(s, p)


def merge_node(s1, c1, s2, c2, overflow=None):
    to_nan = np.isnan(s1) | np.isnan(s2) | opposite_infinities(s1, s2)
    inf1 = ~to_nan & np.isinf(s1)
    inf2 = ~to_nan & ~inf1 & np.isinf(s2)

    # Order by magnitude bits, then TwoSum
    swap = (bits(s1) & MAGNITUDE_MASK) < (bits(s2) & MAGNITUDE_MASK)
    a = _f32(np.where(swap, s2, s1))
    b = _f32(np.where(swap, s1, s2))
    s = add(a, b)
    s_inf = np.isinf(s)
    z = sub(s, a)
    e = sub(b, z)
    c = add(add(c1, c2), e)
    if overflow is not None:
        overflow |= ~(to_nan | inf1 | inf2) & s_inf

    s_out = np.where(inf2, s2, s)
    s_out = np.where(inf1, s1, s_out)
    s_out = np.where(to_nan, CANON_NAN, s_out)
    c_out = np.where(to_nan | inf1 | inf2 | s_inf, ZERO, c)
    return _f32(s_out), _f32(c_out)


def merge_pass(pair):
    s, c = pair
    return plus_zero(s), plus_zero(c)


def max_node(s1, s2):
    return max_rule(s1, s2)


def final_add(s, c, overflow=None):
    r = add(s, c)
    if overflow is not None:
        overflow |= np.isinf(r) & ~np.isinf(s) & ~np.isnan(s)
    return r


def run_partials(mode, prod, prod_lo=None):
    """Return a list of PARTIALS entries, each None or (s, c) arrays."""
    n, dim = prod.shape
    present = min(n, PARTIALS)
    overflow = np.zeros(dim, dtype=bool)

    # Initialize from rows 0 to 7
    s = prod[:present].copy()
    c = np.zeros_like(s) if prod_lo is None else prod_lo[:present].copy()

    # Update group by group; row i goes to partial i mod 8
    for start in range(PARTIALS, n, PARTIALS):
        block = prod[start:start + PARTIALS]
        k = block.shape[0]
        if mode == MODE_MAX:
            s[:k] = max_step(s[:k], block)
        else:
            grown = np.zeros((k, dim), dtype=bool)
            low = None if prod_lo is None else prod_lo[start:start + PARTIALS]
            s[:k], c[:k] = kahan_step(s[:k], c[:k], block, grown, low)
            overflow |= grown.any(axis=0)

    partials = [None] * PARTIALS
    for k in range(present):
        partials[k] = (s[k], c[k])
    return partials, overflow


def merge_tree(mode, partials, overflow):
    level = partials
    while len(level) > 1:
        nxt = []
        for left, right in zip(level[0::2], level[1::2]):
            if left is None and right is None:
                nxt.append(None)
            elif right is None or left is None:
                one = left if right is None else right
                nxt.append(one if mode == MODE_MAX else merge_pass(one))
            elif mode == MODE_MAX:
                nxt.append((max_node(left[0], right[0]), left[1]))
            else:
                nxt.append(merge_node(left[0], left[1], right[0], right[1], overflow))
        level = nxt
    return level[0]


def pool_bag(mode, rows, weights, trace=None):
    """Pool one bag; rows is (n, D) bf16 bits or Q8Rows, weights (n,) bf16 bits."""
    if isinstance(rows, Q8Rows):
        return pool_bag_q8(mode, rows, weights, trace)
    rows = np.asarray(rows, dtype=np.uint16)
    n, dim = rows.shape
    if n == 0:
        if trace is not None:
            trace["overflow"] = np.zeros(dim, dtype=bool)
        return np.zeros(dim, dtype=F32)
    prod = products(mode, rows, weights)
    partials, overflow = run_partials(mode, prod)
    root = merge_tree(mode, partials, overflow)
    if mode == MODE_MAX:
        result = root[0]
    else:
        result = final_add(root[0], root[1], overflow)
    if trace is not None:
        trace["products"] = prod
        trace["overflow"] = overflow
    return _f32(np.asarray(result, dtype=F32))


def pool_bag_q8(mode, rows, weights, trace=None):
    """Pool one bag of Q8 rows with the Q8 product rules."""
    n, dim = rows.shape
    if n == 0:
        if trace is not None:
            trace["overflow"] = np.zeros(dim, dtype=bool)
        return np.zeros(dim, dtype=F32)
    x = rows.x
    if mode == MODE_WEIGHTED:
        p_hi, p_lo, exact = split_products(x, weights)
    else:
        p_hi = canon(x)
        p_lo = None
        exact = p_hi.astype(np.float64)
    partials, overflow = run_partials(mode, p_hi, p_lo)
    root = merge_tree(mode, partials, overflow)
    if mode == MODE_MAX:
        result = root[0]
    else:
        result = final_add(root[0], root[1], overflow)
    if trace is not None:
        trace["x"] = x
        trace["products"] = p_hi
        trace["p_lo"] = p_lo
        trace["exact"] = exact
        trace["overflow"] = overflow
    return _f32(np.asarray(result, dtype=F32))


def format_words(fmt, values):
    if fmt == FMT_F32:
        return bits(values).astype(np.uint32)
    return to_bf16_bits(values)


def poisoned_words(fmt, dim):
    if fmt == FMT_F32:
        return np.full(dim, CANON_NAN_BITS, dtype=np.uint32)
    return np.full(dim, CANON_NAN_BF16, dtype=np.uint16)


def check_float_environment():
    # Stop if the process flushes subnormals, because every result would differ
    tiny = from_bits(np.array([1, 0x00400000], dtype=np.uint32))
    half = F32(0.5)
    min_normal = from_bits(np.array([0x00800000], dtype=np.uint32))
    sums = bits(add(tiny, np.zeros(2, dtype=F32)))
    halved = bits(mul(min_normal, half))
    if sums[0] != 1 or sums[1] != 0x00400000 or halved[0] != 0x00400000:
        raise RuntimeError("the floating-point environment flushes subnormals")


# Dump reader

class Bag:
    def __init__(self, job, number, written, poisoned, entries):
        self.job = job
        self.number = number
        self.written = written
        self.poisoned = poisoned
        self.entries = entries
        self.length = len(entries)
        self.out = None
        self.model = None


class Job:
    def __init__(self, fields):
        (self.ring, self.index, self.table, self.gen, self.mode, self.fmt,
         self.num_bags) = (int(f) for f in fields[:7])
        self.status = int(fields[7], 16)
        self.first_bad = int(fields[8], 16)
        self.bags = []


class Dump:
    """Sequential reader of one dump; yields each bag with what it needs."""

    def __init__(self, path):
        self.path = path
        self.test = None
        self.seed = None
        self.versions = {}
        self.rows = {}
        self.epoch = 0

    def _words(self, fields, width, line_no):
        try:
            values = [int(f, 16) for f in fields]
        except ValueError:
            raise DumpError(f"{self.path}:{line_no}: bad hex word")
        dtype = {32: np.uint32, 16: np.uint16, 8: np.uint8}[width]
        if any(v >> width for v in values):
            raise DumpError(f"{self.path}:{line_no}: word wider than {width} bits")
        return np.array(values, dtype=dtype)

    def bags(self):
        job = None
        bag = None
        with open(self.path, encoding="ascii") as handle:
            lines = handle.read().split("\n")
        if lines == [""]:
            raise DumpError(f"{self.path}: empty dump")
        if lines[-1] != "":
            raise DumpError(f"{self.path}:{len(lines)}: last line is not terminated, the dump was cut short")
        lines.pop()
        for line_no, line in enumerate(lines, 1):
            fields = line.split()
            if not fields:
                raise DumpError(f"{self.path}:{line_no}: blank line")
            kind = fields[0]
            try:
                if kind == "test":
                    if line_no != 1 or len(fields) != 4 or fields[2] != "seed":
                        raise DumpError(f"{self.path}:{line_no}: bad test line")
                    self.test = fields[1]
                    self.seed = int(fields[3])
                    continue
                if self.test is None:
                    raise DumpError(f"{self.path}:{line_no}: dump does not start with a test line")
                if kind == "reset":
                    if bag is not None:
                        yield bag
                        bag = None
                    self.epoch += 1
                    self.versions.clear()
                    self.rows.clear()
                elif kind == "version":
                    # A line without the format field is a bf16 table
                    if len(fields) not in (6, 7):
                        raise DumpError(f"{self.path}:{line_no}: bad version line")
                    table, gen, dim, rows, stride = (int(f) for f in fields[1:6])
                    fmt = int(fields[6]) if len(fields) == 7 else TABLE_BF16
                    if fmt not in (TABLE_BF16, TABLE_Q8):
                        raise DumpError(f"{self.path}:{line_no}: unknown table format {fmt}")
                    self.versions[(table, gen)] = (dim, rows, stride, fmt)
                elif kind == "qrow":
                    table, gen, row = (int(f) for f in fields[1:4])
                    version = self.versions.get((table, gen))
                    if version is None:
                        raise DumpError(f"{self.path}:{line_no}: qrow of unknown version {table}.{gen}")
                    if version[3] != TABLE_Q8:
                        raise DumpError(f"{self.path}:{line_no}: qrow line for bf16 version {table}.{gen}")
                    if len(fields) < 6 or len(fields[4]) != 8 or len(fields[5]) != 8:
                        raise DumpError(f"{self.path}:{line_no}: scale and bias must be 8 hex digits each")
                    if any(len(f) != 2 for f in fields[6:]):
                        raise DumpError(f"{self.path}:{line_no}: codes must be 2 hex digits each")
                    scale, bias = (int(w) for w in self._words(fields[4:6], 32, line_no))
                    codes = self._words(fields[6:], 8, line_no)
                    if len(codes) != version[0]:
                        raise DumpError(f"{self.path}:{line_no}: qrow has {len(codes)} codes, D is {version[0]}")
                    known = self.rows.get((table, gen, row))
                    if known is not None and (known[1:] != (scale, bias) or not np.array_equal(known[0], codes)):
                        raise DumpError(f"{self.path}:{line_no}: row {row} of version {table}.{gen} "
                                        f"changed without a reset line")
                    self.rows[(table, gen, row)] = (codes, scale, bias)
                elif kind == "row":
                    table, gen, row = (int(f) for f in fields[1:4])
                    version = self.versions.get((table, gen))
                    if version is None:
                        raise DumpError(f"{self.path}:{line_no}: row of unknown version {table}.{gen}")
                    if version[3] != TABLE_BF16:
                        raise DumpError(f"{self.path}:{line_no}: row line for Q8 version {table}.{gen}")
                    words = self._words(fields[4:], 16, line_no)
                    if len(words) != version[0]:
                        raise DumpError(f"{self.path}:{line_no}: row has {len(words)} elements, D is {version[0]}")
                    known = self.rows.get((table, gen, row))
                    if known is not None and not np.array_equal(known, words):
                        raise DumpError(f"{self.path}:{line_no}: row {row} of version {table}.{gen} "
                                        f"changed without a reset line")
                    self.rows[(table, gen, row)] = words
                elif kind == "job":
                    if bag is not None:
                        yield bag
                        bag = None
                    if len(fields) != 10:
                        raise DumpError(f"{self.path}:{line_no}: bad job line")
                    job = Job(fields[1:])
                    job.line = line_no
                elif kind == "bag":
                    if bag is not None:
                        yield bag
                        bag = None
                    ring, index, number, written, poisoned, count = (int(f) for f in fields[1:7])
                    pairs = fields[7:]
                    if job is None or (ring, index) != (job.ring, job.index):
                        raise DumpError(f"{self.path}:{line_no}: bag outside its job")
                    if len(pairs) != 2 * count:
                        raise DumpError(f"{self.path}:{line_no}: bag lists {len(pairs)} fields for {count} rows")
                    # An unwritten bag may list entries that were never fetched, as X
                    if written:
                        entries = [(int(pairs[2 * i]), int(pairs[2 * i + 1], 16)) for i in range(count)]
                    else:
                        entries = []
                    bag = Bag(job, number, written, poisoned, entries)
                    bag.line = line_no
                    job.bags.append(bag)
                elif kind == "length":
                    ring, index, number, rows = (int(f) for f in fields[1:5])
                    if len(fields) != 5 or bag is None or (ring, index, number) != (job.ring, job.index, bag.number):
                        raise DumpError(f"{self.path}:{line_no}: length line outside its bag")
                    bag.length = rows
                elif kind in ("out", "model"):
                    ring, index, number = (int(f) for f in fields[1:4])
                    if bag is None or (ring, index, number) != (job.ring, job.index, bag.number):
                        raise DumpError(f"{self.path}:{line_no}: {kind} line outside its bag")
                    width = 32 if job.fmt == FMT_F32 else 16
                    words = self._words(fields[4:], width, line_no)
                    setattr(bag, kind, words)
                else:
                    raise DumpError(f"{self.path}:{line_no}: unknown line kind '{kind}'")
            except (ValueError, IndexError):
                raise DumpError(f"{self.path}:{line_no}: unparsed line")
            if kind in ("out", "model") and bag.out is not None and bag.model is not None:
                yield bag
                bag = None
        if bag is not None:
            yield bag

    def table_format(self, bag):
        version = self.versions.get((bag.job.table, bag.job.gen))
        return TABLE_BF16 if version is None else version[3]

    def bag_inputs(self, bag):
        """Return (dim, rows, weights array, poison reason) of a bag; rows is Q8Rows for a Q8 table."""
        job = bag.job
        version = self.versions.get((job.table, job.gen))
        if version is None:
            raise DumpError(f"{self.path}:{bag.line}: job's version {job.table}.{job.gen} was never dumped")
        dim, num_rows, _, fmt = version
        reason = None
        if max(bag.length, len(bag.entries)) > MAX_BAG_ROWS:
            reason = "bag too long"
        elif any(row >= num_rows for row, _ in bag.entries):
            reason = "index out of range"
        elif bag.poisoned and job.status & ST_ROW_READ_ERR:
            reason = "poisoned in the dump"
        if reason is not None:
            return dim, None, None, reason
        if fmt == TABLE_Q8:
            return (dim,) + self._q8_inputs(bag, dim) + (None,)
        rows = np.zeros((len(bag.entries), dim), dtype=np.uint16)
        weights = np.zeros(len(bag.entries), dtype=np.uint16)
        for i, (row, weight) in enumerate(bag.entries):
            data = self.rows.get((job.table, job.gen, row))
            if data is None:
                raise DumpError(f"{self.path}:{bag.line}: row {row} of version {job.table}.{job.gen} missing from the dump")
            rows[i] = data
            weights[i] = weight
        return dim, rows, weights, None


    def _q8_inputs(self, bag, dim):
        job = bag.job
        n = len(bag.entries)
        codes = np.zeros((n, dim), dtype=np.uint8)
        scale = np.zeros(n, dtype=np.uint32)
        bias = np.zeros(n, dtype=np.uint32)
        weights = np.zeros(n, dtype=np.uint16)
        for i, (row, weight) in enumerate(bag.entries):
            data = self.rows.get((job.table, job.gen, row))
            if data is None:
                raise DumpError(f"{self.path}:{bag.line}: row {row} of version {job.table}.{job.gen} missing from the dump")
            codes[i], scale[i], bias[i] = data
            weights[i] = weight
        return Q8Rows(codes, scale, bias), weights


def expected_words(dump, bag):
    dim, rows, weights, reason = dump.bag_inputs(bag)
    if reason is not None:
        return poisoned_words(bag.job.fmt, dim), reason
    values = pool_bag(bag.job.mode, rows, weights)
    return format_words(bag.job.fmt, values), None


def describe(words, width):
    return " ".join(f"{int(w):0{width // 4}x}" for w in words)


def replay_file(path, totals, verbose):
    dump = Dump(path)
    passed = failed = skipped = 0
    from_dump = 0
    q8_bags = 0
    print(f"replay: {path}")
    for bag in dump.bags():
        job = bag.job
        where = f"{path}: test {dump.test} ring {job.ring} index {job.index} bag {bag.number}"
        if not bag.written:
            skipped += 1
            continue
        if bag.out is None:
            if job.status & ST_ABORTED:
                skipped += 1
                continue
            print(f"FAIL {where}: bag written by the model but no output was observed")
            failed += 1
            continue
        want, reason = expected_words(dump, bag)
        width = 32 if job.fmt == FMT_F32 else 16
        if dump.table_format(bag) == TABLE_Q8:
            q8_bags += 1
        if reason == "poisoned in the dump":
            from_dump += 1
        problems = []
        if len(bag.out) != len(want):
            problems.append(f"design wrote {len(bag.out)} elements, D is {len(want)}")
        else:
            diff = np.nonzero(bag.out != want)[0]
            if len(diff):
                e = diff[:4]
                problems.append(f"design differs in {len(diff)} elements, first {[int(i) for i in e]}: "
                                f"design {describe(bag.out[e], width)} replay {describe(want[e], width)}")
        if bag.model is not None and len(bag.model) != len(want):
            problems.append(f"model line has {len(bag.model)} elements, D is {len(want)}")
        elif bag.model is not None:
            mdiff = np.nonzero(bag.model != want)[0]
            if len(mdiff):
                e = mdiff[:4]
                problems.append(f"model differs in {len(mdiff)} elements, first {[int(i) for i in e]}: "
                                f"model {describe(bag.model[e], width)} replay {describe(want[e], width)}")
        if problems:
            failed += 1
            print(f"FAIL {where} (mode {job.mode}, fmt {job.fmt}, {len(bag.entries)} rows): "
                  + "; ".join(problems))
        else:
            passed += 1
            if verbose:
                print(f"ok   {where}: {len(bag.entries)} rows{', ' + reason if reason else ''}")
        if (passed + failed) % 100 == 0:
            print(f"replay: {path}: {passed + failed} bags compared")
    print(f"replay: {path}: test {dump.test} seed {dump.seed}: {passed} bags agree, {failed} differ, "
          f"{skipped} not written, {from_dump} poisoned by the dump's row-error flag, "
          f"{q8_bags} of the compared bags from Q8 tables")
    if passed + failed == 0:
        print(f"FAIL {path}: no bag was compared")
        failed += 1
    totals[0] += passed
    totals[1] += failed


def main():
    parser = argparse.ArgumentParser(description="Replay top-level test dumps bit for bit")
    parser.add_argument("dumps", nargs="+", help="dump files written by the top-level testbench")
    parser.add_argument("--verbose", action="store_true", help="print every bag that agrees")
    args = parser.parse_args()
    check_float_environment()
    totals = [0, 0]
    for path in args.dumps:
        try:
            replay_file(path, totals, args.verbose)
        except (OSError, DumpError, UnicodeDecodeError) as err:
            print(f"FAIL {path}: {err}")
            totals[1] += 1
    print(f"{totals[0]} passed, {totals[1]} failed")
    return 0 if totals[1] == 0 and totals[0] > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
