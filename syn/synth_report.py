#!/usr/bin/env python3
"""Synthesis report of either build against the storage plan."""

import argparse
import math
import re
import sys
from collections import defaultdict

# Arrays of the storage plan that map to register-file tiles: a pattern for
# the path of the RAM wrapper instance, the tiles of the plan and their cell.
# The wrapper takes the 32-entry tile for arrays of up to 32 entries and the
# 128-entry tile for deeper ones.
LARGE_TILE = "fakeregfile_128x64"
SMALL_TILE = "fakeregfile_32x46"
MACRO_ARRAYS = [
    ("Reorder data buffer", r"^u_rob\.u_buffer$", 16, LARGE_TILE),
    ("Partial banks", r"^u_accum\.gen_bank\[[01]\]\.u_bank$", 32, LARGE_TILE),
    ("Table directory", r"^u_vermgr\.u_directory$", 2, LARGE_TILE),
    # Tokens take release queue entries of their own, so the queue holds 256
    # entries rather than one per tag
    ("Release queue", r"^u_rob\.u_queue$", 4, LARGE_TILE),
    # Short bags keep up to 16 merged results in flight, so 512 bits take 12
    # tiles of 46 bits with 16 of their 32 entries used
    ("Merge result buffer", r"^u_merge\.u_out\.u_result_ram$", 12, SMALL_TILE),
]

# Arrays of the storage plan that stay in flops: a pattern for the register
# path and the bits expected (None where the plan gives only an estimate).
FLOP_ARRAYS = [
    ("Per-tag buffer base", r"^u_rob\.tag_base_q$", 128 * 9),
    ("Job table", r"^u_ctrl\.u_admit\.jobs_q$", None),
]

PATHS_SHOWN = 10

# The engine's one clock, 575 MHz
CLOCK_PERIOD_PS = 1739.0

# The top of build Q holds the block as this instance, so its paths are
# compared with the plan without it
WRAPPER_PREFIX = "u_top."

SCALARS = {
    "design": str,
    "period_ps": float,
    "worst_slack_ps": float,
    "total_negative_slack_ps": float,
    "cells": int,
    "area_um2": float,
    "flops": int,
    "macros": int,
    "clock_slack_ps": float,
}


class ReportError(Exception):
    pass


def register_group(pin):
    """Name a register or port by its path without bit indexes."""
    name = re.sub(r"/[A-Za-z0-9_]+$", "", pin)
    name = re.sub(r"\$.*$", "", name)
    return re.sub(r"\[[^\]]*\]", "", name)


def unwrap(name):
    """Drop the build Q wrapper's instance from an instance path."""
    return name[len(WRAPPER_PREFIX):] if name.startswith(WRAPPER_PREFIX) else name


def read_summary(path):
    summary = {"macro_group": [], "macro_area_um2": {}, "flop_group": [],
               "flop_group_area_um2": {}, "path": []}
    ended = False
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.rstrip("\n").split("\t")
            key = fields[0]
            where = f"{path}:{number}"
            if ended:
                raise ReportError(f"{where}: text after the end line")
            try:
                if key == "end" and len(fields) == 1:
                    ended = True
                elif key in summary and key in list(SCALARS) + ["estimate_slack_ps"]:
                    raise ReportError(f"{where}: {key} given twice")
                elif key in SCALARS and len(fields) == 2:
                    summary[key] = SCALARS[key](fields[1])
                    if SCALARS[key] is float and not math.isfinite(summary[key]):
                        raise ValueError
                elif key == "estimate_slack_ps" and len(fields) == 4:
                    summary[key] = (float(fields[1]), fields[2], fields[3])
                    if not math.isfinite(summary[key][0]):
                        raise ValueError
                elif key == "macro_group" and len(fields) == 4:
                    summary[key].append((unwrap(fields[1]), fields[2], int(fields[3])))
                elif key == "macro_area_um2" and len(fields) == 3:
                    summary[key][fields[1]] = float(fields[2])
                elif key == "flop_group" and len(fields) == 3:
                    summary[key].append((unwrap(fields[1]), int(fields[2])))
                elif key == "flop_group_area_um2" and len(fields) == 3:
                    summary[key][unwrap(fields[1])] = float(fields[2])
                elif key == "path" and len(fields) == 4:
                    summary[key].append((float(fields[1]), fields[2], fields[3]))
                else:
                    raise ValueError
            except ValueError:
                raise ReportError(f"{where}: line not understood: {line.rstrip()}")
    if not ended:
        raise ReportError(f"{path}: no end line, the summary is cut short")
    missing = [key for key in list(SCALARS) + ["estimate_slack_ps"] if key not in summary]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    if not summary["path"]:
        raise ReportError(f"{path}: no timed setup path")
    unpriced = sorted({cell for _, cell, _ in summary["macro_group"]}
                      - set(summary["macro_area_um2"]))
    if unpriced:
        raise ReportError(f"{path}: no area for macro {', '.join(unpriced)}")
    unpriced = [group for group, _ in summary["flop_group"]
                if group not in summary["flop_group_area_um2"]]
    if unpriced:
        raise ReportError(f"{path}: no area for register group {unpriced[0]}")
    return summary


def report_timing(summary, failures):
    print("Timing")
    period = summary["period_ps"]
    print(f"  Clock period {period:.0f} ps ({1e6 / period:.0f} MHz)")
    if period != CLOCK_PERIOD_PS:
        failures.append(f"synthesized for {period:.0f} ps, not the clock of {CLOCK_PERIOD_PS:.0f} ps")

    # The layout estimate decides, since it counts wires, clock tree and repair
    clock_slack = summary["clock_slack_ps"]
    slack, start, end = summary["estimate_slack_ps"]
    print(f"  Slack by the layout estimate: {clock_slack:.1f} ps")
    print(f"  Worst estimated path: {slack:.1f} ps, {start} -> {end}")
    if clock_slack < 0:
        failures.append(f"the clock is missed by {-clock_slack:.1f} ps in the layout estimate")
    if slack < 0:
        failures.append(f"estimated path with {slack:.1f} ps: {start} -> {end}")

    # Ideal clocks without repair are pessimistic, so they are listed only
    worst = summary["worst_slack_ps"]
    failing = sum(1 for slack, _, _ in summary["path"] if slack < 0)
    more = "+" if failing == len(summary["path"]) else ""
    print(f"  Worst slack with ideal clocks, before repair: {worst:.1f} ps, "
          f"total {summary['total_negative_slack_ps']:.1f} ps, "
          f"{failing}{more} endpoints below zero")

    # Show the worst endpoint of each pair of register groups
    worst_paths = {}
    for slack, start, end in summary["path"]:
        key = (register_group(start), register_group(end))
        if key not in worst_paths or slack < worst_paths[key][0]:
            worst_paths[key] = (slack, start, end)
    ranked = sorted(worst_paths.values())[:PATHS_SHOWN]
    print("  Worst setup paths with ideal clocks, one per start and end register:")
    print(f"  {'slack ps':>9}  startpoint -> endpoint")
    for slack, start, end in ranked:
        print(f"  {slack:9.1f}  {start} -> {end}")


def report_cells(summary):
    print("Cells")
    print(f"  Cells {summary['cells']}, flops {summary['flops']}, macros {summary['macros']}")
    counts = defaultdict(int)
    for _, cell, count in summary["macro_group"]:
        counts[cell] += count
    flop_area = sum(summary["flop_group_area_um2"].values())
    macro_area = sum(summary["macro_area_um2"][cell] * count for cell, count in counts.items())
    print(f"  Area {summary['area_um2']:.1f} um2: flops {flop_area:.1f}, macros {macro_area:.1f}, "
          f"other cells {summary['area_um2'] - flop_area - macro_area:.1f}")
    for cell, count in sorted(counts.items()):
        each = summary["macro_area_um2"][cell]
        print(f"  Macro {cell}: {count} x {each:.3f} = {count * each:.1f} um2")
    units = defaultdict(int)
    for group, count in summary["flop_group"]:
        units[group.split(".")[0] if "." in group else "(top)"] += count
    print("  Flops by unit: " + ", ".join(f"{unit} {count}" for unit, count in sorted(units.items())))


def report_storage(summary, failures):
    print("Storage against the plan")
    print(f"  {'Array':<26}{'Plan':>14}{'Found':>14}  {'Cell':<20}Result")
    matched = set()
    for label, pattern, tiles, tile_cell in MACRO_ARRAYS:
        groups = [(wrapper, cell, count) for wrapper, cell, count in summary["macro_group"]
                  if re.search(pattern, wrapper)]
        matched.update(wrapper for wrapper, _, _ in groups)
        found = sum(count for _, cell, count in groups if cell == tile_cell)
        others = sorted({cell for _, cell, _ in groups if cell != tile_cell})
        result = "ok" if found == tiles and not others else "MISMATCH"
        if found != tiles:
            failures.append(f"{label}: {found} x {tile_cell} where the plan has {tiles}")
        if others:
            failures.append(f"{label}: {', '.join(others)} where the plan has only {tile_cell}")
        print(f"  {label:<26}{tiles:>8} tiles{found:>8} tiles  {tile_cell:<20}{result}")
        for wrapper, cell, count in groups:
            print(f"    {wrapper}: {count} x {cell}")
    for wrapper, cell, count in summary["macro_group"]:
        if wrapper not in matched:
            failures.append(f"macros outside the plan: {wrapper} ({count} x {cell})")
            print(f"  {'Outside the plan':<26}{0:>8} tiles{count:>8} tiles  MISMATCH ({wrapper})")
    for label, pattern, bits in FLOP_ARRAYS:
        found = sum(count for group, count in summary["flop_group"] if re.search(pattern, group))
        on_macros = [wrapper for wrapper, _, _ in summary["macro_group"] if re.search(pattern, wrapper)]
        ok = found > 0 and not on_macros and (bits is None or found == bits)
        plan = f"{bits} flops" if bits is not None else "flops"
        if not ok:
            failures.append(f"{label}: {found} flops where the plan has {plan}")
        print(f"  {label:<26}{plan:>14}{found:>8} flops  {'ok' if ok else 'MISMATCH'}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("summary", help="summary.txt of the synthesis run")
    parser.add_argument("--timing-only", action="store_true",
                        help="skip the storage check, for a unit synthesized alone")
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
    if not args.timing_only:
        report_storage(summary, failures)
    for failure in failures:
        print(f"synth report: FAILED: {failure}")
    print(f"synth report: {'failed' if failures else 'passed'}, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
