#!/usr/bin/env python3
"""Synthesis report of the PQ retrieval engine against its storage plan."""

import argparse
import re
import sys

from synth_report import ReportError, read_summary, report_cells, report_timing

LARGE_TILE = "fakeregfile_128x64"
LUT_MACRO = "fakeram7_256x32"

# Stores held in macros: a label, the plan's size, the path of the RAM
# wrapper instances without indexes, the macro cell of the plan, and the
# tiles that the plan's size takes, or None where the plan gives only the
# form. Each must be built of that cell alone, with no flops but the
# wrapper's read-row select.
MACRO_STORES = [
    ("Data buffer", "512 x 256 b", r"u_reader\.u_release\.u_buffer", LARGE_TILE, 16),
    ("LUT", "32 x 256 x 32 b", r"u_scan\.gen_bank\.u_ram", LUT_MACRO, 32),
    # Each entry holds the score, the segment and the position
    ("Result buffer", "256 x 62 b", r"u_out\.u_results", LARGE_TILE, 2),
    ("Identifier rules", "4 x 64 rules", r"u_out\.u_rules", LARGE_TILE, None),
    # The reader's release queue is not in the storage table; its 256
    # entries of one tag each take one tile
    ("Release queue (reader)", "256 entries", r"u_reader\.u_release\.u_queue", LARGE_TILE, 1),
]

# Stores held in flops: a label, the plan's size, the register groups and
# the bits expected. The order key is the mapped score, segment and position.
ORDER_BITS = 32 + 6 + 24
LIST_CELLS = 256
QUEUES = 4
QUEUE_ENTRIES = 32
QUEUE_LIMIT_BITS = 4096
WINDOW_ENTRIES = 32
FLOP_STORES = [
    # Each cell holds the order key, the score's sign and a valid bit
    ("Sorted list", "256 cells", r"u_topk\.u_list\.gen_cell\.u_cell\.entry_\w+",
     LIST_CELLS * (ORDER_BITS + 2)),
    # Each entry holds the order key, the score's sign and the job slot
    ("Candidate queues", "4 x 32 entries", r"u_topk\.gen_queue\.u_queue\.storage",
     QUEUES * QUEUE_ENTRIES * (ORDER_BITS + 1 + 2)),
    # The output unit's window of identifier reads is not in the storage
    # table; each of its entries holds a score and an identifier
    ("Identifier window", "32 entries", r"u_out\.window_(score|id)_q", WINDOW_ENTRIES * 64),
]
LIST_PASS = r"u_topk\.u_list\.gen_cell\.u_cell\.pass_\w+"

ROW_SELECT = ".gen_macros.read_row_q"


def without_indexes(path):
    return re.sub(r"\[[^\]]*\]", "", path)


def flops_of(summary, pattern):
    """Flops and their area in the register groups that match a pattern."""
    groups = [(group, count) for group, count in summary["flop_group"]
              if re.fullmatch(pattern, group)]
    count = sum(count for _, count in groups)
    area = sum(summary["flop_group_area_um2"][group] for group, _ in groups)
    return count, area


def report_storage(summary, failures):
    print("Storage against the plan")
    print(f"  {'Store':<24}{'Plan':>16}  {'Form':<24}{'Found':<36}{'Area um2':>10}  Result")
    macro_area = summary["macro_area_um2"]
    matched = set()
    store_area = 0.0

    # Stores in macros
    for label, size, path, cell, tiles in MACRO_STORES:
        groups = [(wrapper, kind, count) for wrapper, kind, count in summary["macro_group"]
                  if re.fullmatch(path, without_indexes(wrapper))]
        matched.update(wrapper for wrapper, _, _ in groups)
        found = sum(count for _, kind, count in groups if kind == cell)
        others = sorted({kind for _, kind, _ in groups if kind != cell})
        flops = [(group, count) for group, count in summary["flop_group"]
                 if re.match(path + r"\.", group) and not group.endswith(ROW_SELECT)]
        flop_count = sum(count for _, count in flops)
        flop_area = sum(summary["flop_group_area_um2"][group] for group, _ in flops)
        area = sum(macro_area[kind] * count for _, kind, count in groups) + flop_area
        store_area += area
        problems = []
        if found == 0:
            problems.append(f"no {cell}")
        if tiles is not None and found != tiles:
            problems.append(f"{found} x {cell} where the plan takes {tiles}")
        if others:
            problems.append(f"{', '.join(others)} where the plan has only {cell}")
        for group, count in flops:
            problems.append(f"{count} flops in {group} where the plan has only {cell}")
        for problem in problems:
            failures.append(f"{label}: {problem}")
        plan = f"{tiles} x {cell}" if tiles is not None else f"{cell}"
        held = f"{found} x {cell}" + (f", {flop_count} flops" if flop_count else "")
        print(f"  {label:<24}{size:>16}  {plan:<24}{held:<36}{area:>10.1f}  "
              f"{'MISMATCH' if problems else 'ok'}")

    for wrapper, kind, count in summary["macro_group"]:
        if wrapper not in matched:
            failures.append(f"macros outside the plan: {wrapper} ({count} x {kind})")
            print(f"  {'Outside the plan':<24}{'':>16}  {'none':<24}{count} x {kind} in {wrapper}  MISMATCH")

    # Stores in flops
    for label, size, pattern, bits in FLOP_STORES:
        found, area = flops_of(summary, pattern)
        on_macros = [wrapper for wrapper, _, _ in summary["macro_group"]
                     if re.match(pattern, without_indexes(wrapper) + ".")]
        store_area += area
        problems = []
        if found != bits:
            problems.append(f"{found} flops where the plan takes {bits}")
        if on_macros:
            problems.append(f"macros in {', '.join(on_macros)}")
        for problem in problems:
            failures.append(f"{label}: {problem}")
        print(f"  {label:<24}{size:>16}  {f'{bits} flops':<24}{f'{found} flops':<36}{area:>10.1f}  "
              f"{'MISMATCH' if problems else 'ok'}")

    # Each candidate queue stays under the flop limit of one array
    queue_bits = flops_of(summary, FLOP_STORES[1][2])[0] // QUEUES
    if queue_bits >= QUEUE_LIMIT_BITS:
        failures.append(f"Candidate queues: {queue_bits} bits each, not under {QUEUE_LIMIT_BITS}")
    print(f"  Each candidate queue holds {queue_bits} bits, under {QUEUE_LIMIT_BITS} in the plan: "
          f"{'ok' if queue_bits < QUEUE_LIMIT_BITS else 'MISMATCH'}")

    # Pipeline registers of the list, beside its entries
    passing, passing_area = flops_of(summary, LIST_PASS)
    print(f"  The list's cells pass candidates on through {passing} more flops ({passing_area:.1f} um2)")
    print(f"  Stores above: {store_area:.1f} um2 of {summary['area_um2']:.1f} um2 "
          f"({100 * store_area / summary['area_um2']:.1f}%)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("summary", help="summary.txt of the synthesis run")
    args = parser.parse_args()

    try:
        summary = read_summary(args.summary)
    except (OSError, ReportError) as error:
        print(f"synth report: FAILED: {error}")
        return 1

    failures = []
    print(f"Synthesis report: {summary['design']}")
    report_timing(summary, failures)
    report_cells(summary)
    report_storage(summary, failures)
    for failure in failures:
        print(f"synth report: FAILED: {failure}")
    print(f"synth report: {'failed' if failures else 'passed'}, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
