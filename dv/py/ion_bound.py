# Error bound of binary32 sums

import argparse
import math
import sys

import numpy as np

import ion_replay as rp

BOUND = 2.0 ** -22
CANCEL_RATIO = 1e-3

# A Q8 weighted row whose p_hi lies below 2^-117 may carry an inexact p_lo
LOW_PART_EXACT_FROM = 2.0 ** -117
LOW_PART_ERROR = 2.0 ** -150


class Figures:
    def __init__(self):
        self.bags_passed = 0
        self.bags_failed = 0
        self.elements = 0
        self.cancelling = 0
        self.exact_zero = 0
        self.skipped = {}
        self.sizes = []
        self.worst = 0.0
        self.worst_where = "none"
        self.q8_elements = 0
        self.q8_bags = 0
        self.q8_low_rows = 0
        self.q8_worst = 0.0
        self.q8_worst_where = "none"
        self.q8_worst_by = {}

    def note_q8(self, label, ratio, where):
        if ratio >= self.q8_worst_by.get(label, (-1.0, ""))[0]:
            self.q8_worst_by[label] = (ratio, where)

    def skip(self, reason, count=1):
        self.skipped[reason] = self.skipped.get(reason, 0) + count


def normal_or_zero(column):
    u = rp.bits(column) & rp.MAGNITUDE_MASK
    exponent = u >> 23
    return (u == 0) | ((exponent != 0) & (exponent != 0xFF))


def check_bag(dump, bag, figures, use_replay, where):
    job = bag.job
    if job.mode == rp.MODE_MAX:
        figures.skip("max-mode bags")
        return None
    if job.fmt != rp.FMT_F32:
        figures.skip("bf16-output bags")
        return None
    if not bag.written:
        figures.skip("unwritten bags")
        return None
    if len(bag.entries) == 0:
        figures.skip("empty bags")
        return None
    dim, rows, weights, reason = dump.bag_inputs(bag)
    if reason is not None:
        figures.skip("poisoned bags")
        return None

    # Take the observed result, or the replay's for a stimulus file
    q8 = dump.table_format(bag) == rp.TABLE_Q8
    trace = {}
    replayed = rp.pool_bag(job.mode, rows, weights, trace)
    if use_replay:
        result = replayed
    elif bag.out is None:
        if job.status & rp.ST_ABORTED:
            figures.skip("unwritten bags")
            return None
        print(f"FAIL {where}: no output was observed")
        return False
    else:
        if len(bag.out) != dim:
            print(f"FAIL {where}: design wrote {len(bag.out)} elements, D is {dim}")
            return False
        result = rp.from_bits(bag.out.astype(np.uint32))

    prod = trace["products"]
    overflow = trace["overflow"]
    if q8:
        # Sum over the exact w*x of the rule's x; rows whose p_lo may be inexact add 2^-150 each
        exact_products = trace["exact"]
        low_rows = np.zeros(prod.shape, dtype=bool)
        if job.mode == rp.MODE_WEIGHTED:
            low_rows = (np.abs(prod.astype(np.float64)) < LOW_PART_EXACT_FROM) & (exact_products != 0)
    else:
        exact_products = prod.astype(np.float64)
    ok = True
    checked = 0
    for e in range(dim):
        column = prod[:, e]
        allowance = 0.0
        if q8:
            if not (np.isfinite(column).all() and np.isfinite(exact_products[:, e]).all()):
                figures.skip("Q8 elements with a non-finite value or product")
                continue
            low = int(low_rows[:, e].sum())
            allowance = LOW_PART_ERROR * low
            figures.q8_low_rows += low
        elif not normal_or_zero(column).all():
            figures.skip("elements with a subnormal or non-finite product")
            continue
        if overflow[e]:
            figures.skip("elements whose partial or node sum overflowed")
            continue
        if not np.isfinite(result[e]):
            print(f"FAIL {where} element {e}: result {int(rp.bits(result[e])):#010x} is not finite "
                  f"although no sum overflowed")
            ok = False
            continue

        # Sum exactly; the error is rounded once, from its exact value
        values = exact_products[:, e].tolist()
        absolute = math.fsum(abs(v) for v in values)
        exact = math.fsum(values)
        error = math.fsum(values + [-float(result[e])])
        limit = BOUND * absolute + allowance
        ratio = abs(error) / limit if limit > 0 else (0.0 if error == 0 else math.inf)
        checked += 1
        if q8:
            mode_name = {rp.MODE_SUM: "sum", rp.MODE_WEIGHTED: "weighted"}[job.mode]
            kind = "cancelling" if absolute > 0 and abs(exact) < CANCEL_RATIO * absolute else "other"
            place = f"{where} element {e}"
            figures.note_q8(f"{mode_name} mode, {kind} elements", ratio, place)
            if low:
                # Show how much of the allowance for inexact p_lo was used
                plain = abs(error) / (BOUND * absolute) if absolute > 0 else 0.0
                figures.note_q8("weighted elements with products below 2^-117, without their 2^-150 allowance",
                                plain, place)
        if q8 and ratio > figures.q8_worst:
            figures.q8_worst = ratio
            figures.q8_worst_where = (f"{where} element {e} ({len(bag.entries)} rows, mode {job.mode}): result "
                                      f"{float(result[e]):.9g}, exact {exact:.9g}, sum of magnitudes {absolute:.9g}")
        if absolute > 0 and abs(exact) < CANCEL_RATIO * absolute:
            figures.cancelling += 1
        if exact == 0 and absolute > 0:
            figures.exact_zero += 1
        if ratio > figures.worst:
            figures.worst = ratio
            figures.worst_where = (f"{where} element {e} ({len(bag.entries)} rows): result {float(result[e]):.9g}, "
                                   f"exact {exact:.9g}, sum of magnitudes {absolute:.9g}")
        if ratio > 1.0:
            ok = False
            print(f"FAIL {where} element {e}: error {error:.6g} exceeds 2^-22 times {absolute:.6g} "
                  f"(ratio {ratio:.4f}); result {float(result[e]):.9g}, exact {exact:.9g}")
    figures.elements += checked
    if q8:
        figures.q8_elements += checked
    if not checked:
        return None if ok else False
    figures.sizes.append(len(bag.entries))
    if q8:
        figures.q8_bags += 1
    return ok


def bound_file(path, figures, use_replay):
    dump = rp.Dump(path)
    print(f"bound: {path}{' (replayed results, no design output)' if use_replay else ''}")
    seen = 0
    for bag in dump.bags():
        job = bag.job
        where = f"{path}: ring {job.ring} index {job.index} bag {bag.number}"
        verdict = check_bag(dump, bag, figures, use_replay, where)
        if verdict is True:
            figures.bags_passed += 1
        elif verdict is False:
            figures.bags_failed += 1
        seen += 1
        if seen % 50 == 0:
            print(f"bound: {path}: {seen} bags, {figures.elements} elements checked so far")
    print(f"bound: {path}: test {dump.test} seed {dump.seed}, {seen} bags read")


def main():
    parser = argparse.ArgumentParser(description="Check binary32 results against the error bound")
    parser.add_argument("dumps", nargs="+", help="dump files, or stimulus files with --replay-only")
    parser.add_argument("--replay-only", action="store_true",
                        help="check the replay's own results; measures the arithmetic, not the design")
    args = parser.parse_args()
    rp.check_float_environment()
    figures = Figures()
    for path in args.dumps:
        try:
            bound_file(path, figures, args.replay_only)
        except (OSError, rp.DumpError, UnicodeDecodeError) as err:
            print(f"FAIL {path}: {err}")
            figures.bags_failed += 1

    # Report the figures
    sizes = figures.sizes
    print(f"bound: {len(sizes)} bags with checked elements, {figures.elements} elements checked")
    if sizes:
        print(f"bound: bag sizes {min(sizes)} to {max(sizes)} rows, {sum(s >= 1000 for s in sizes)} of "
              f"1,000 rows or more, {sum(s == rp.MAX_BAG_ROWS for s in sizes)} of 4,096 rows")
    print(f"bound: {figures.cancelling} elements cancel (exact sum below 1e-3 of the sum of magnitudes), "
          f"{figures.exact_zero} with an exact sum of zero")
    for reason, count in sorted(figures.skipped.items()):
        print(f"bound: not checked: {count} {reason}")
    print(f"bound: worst error {figures.worst:.4f} of the bound "
          f"({figures.worst * 2:.4f} x 2^-23 of the sum of magnitudes) at {figures.worst_where}")
    print(f"bound: Q8 tables: {figures.q8_bags} bags, {figures.q8_elements} elements checked, "
          f"{figures.q8_low_rows} weighted products below 2^-117 given 2^-150 each")
    for label, (ratio, place) in sorted(figures.q8_worst_by.items()):
        print(f"bound: Q8 {label}: worst {ratio:.4f} of the bound at {place}")
    print(f"bound: Q8 worst error {figures.q8_worst:.4f} of the bound at {figures.q8_worst_where}")
    if figures.elements == 0:
        print("FAIL no element was eligible for the bound")
        figures.bags_failed += 1
    print(f"{figures.bags_passed} passed, {figures.bags_failed} failed")
    return 0 if figures.bags_failed == 0 and figures.elements > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
