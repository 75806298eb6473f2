#!/usr/bin/env python3
"""Layout sign-off check."""

import json
import math
import re
import sys
from pathlib import Path

from synth_report import CLOCK_PERIOD_PS

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_json(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} does not parse: {error}") from error
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    unread = [key for key in keys
              if isinstance(metrics[key], bool) or not isinstance(metrics[key], (int, float))]
    if unread:
        raise ReportError(f"{path} gives no number for {', '.join(unread)}")
    return metrics


def read_signoff(path):
    """Read the corner slacks and net counts that the final hook writes."""
    slacks = {}
    nets = None
    ended = False
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if ended:
            raise ReportError(f"{path}:{number}: text after the end line")
        if len(words) == 4 and words[0] == "slack":
            corner, side, value = words[1:]
            if value == "none":
                raise ReportError(f"{path}:{number}: no constrained {side} path at {corner}")
            if (corner, side) in slacks:
                raise ReportError(f"{path}:{number}: {corner} {side} given twice")
            try:
                slacks[(corner, side)] = float(value)
            except ValueError as error:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'") from error
            if not math.isfinite(slacks[(corner, side)]):
                raise ReportError(f"{path}:{number}: no finite slack in '{line}'")
        elif len(words) == 4 and words[0] == "nets" and words[2] == "unrouted":
            if nets is not None:
                raise ReportError(f"{path}:{number}: net count given twice")
            try:
                nets = (int(words[1]), int(words[3]))
            except ValueError as error:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'") from error
        elif words == ["end"]:
            ended = True
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    if not ended:
        raise ReportError(f"{path} is cut short (no end line)")
    missing = [f"{c} {s}" for c in CORNERS for s in SIDES if (c, s) not in slacks]
    if missing:
        raise ReportError(f"{path} lacks the slack of {', '.join(missing)}")
    if nets is None:
        raise ReportError(f"{path} lacks the net count")
    return slacks, nets


def read_clocks(path):
    """Read the clocks that the final constraints create, name and period."""
    clocks = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.startswith("create_clock"):
            continue
        match = re.match(r"create_clock -name (\S+) -period (\S+) ", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        try:
            clocks.append((match.group(1), float(match.group(2))))
        except ValueError as error:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from error
    return clocks


def count_drc(path):
    """Count the violations of the router's DRC report."""
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif not line.strip():
            continue
        elif not line.startswith((" ", "\t")) or count == 0:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def last_router_count(path):
    counts = re.findall(r"Number of violations = (\d+)\.", read_text(path))
    if not counts:
        raise ReportError(f"{path} has no violation count of the router")
    return int(counts[-1])


def check(work, top):
    reports = work / "reports" / "asap7" / top / "base"
    results = work / "results" / "asap7" / top / "base"
    logs = work / "logs" / "asap7" / top / "base"
    failures = []

    # Read every report, noting each that is missing or does not parse
    def attempt(reader, *args):
        try:
            return reader(*args)
        except ReportError as error:
            failures.append(str(error))
            return None

    signoff = attempt(read_signoff, reports / "6_ion_signoff.rpt")
    clocks = attempt(read_clocks, results / "6_final.sdc")
    drc_report = attempt(count_drc, reports / "5_route_drc.rpt")
    drc_log = attempt(last_router_count, logs / "5_2_route.log")
    route = attempt(read_json, logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    final = attempt(
        read_json,
        logs / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__instance__utilization",
            "finish__design__core__area",
            "finish__design__die__area",
            "finish__timing__setup__ws",
            "finish__timing__hold__ws",
        ],
    )

    # Print the figures that were read
    print(f"pnr report: {top}")
    if final is not None:
        print(f"  cells {final['finish__design__instance__count__stdcell']} standard, "
              f"{final['finish__design__instance__count__macros']} macros")
        print(f"  area {final['finish__design__instance__area']:.1f} um2 in a core of "
              f"{final['finish__design__core__area']:.1f} um2 (die "
              f"{final['finish__design__die__area']:.1f} um2), utilization "
              f"{100 * final['finish__design__instance__utilization']:.1f}%")
    if signoff is not None:
        slacks, (nets, unrouted) = signoff
        for corner in CORNERS:
            print(f"  {corner}: setup slack {slacks[(corner, 'setup')]:.1f} ps, "
                  f"hold slack {slacks[(corner, 'hold')]:.1f} ps")
        print(f"  nets {nets}, unrouted {unrouted}")
    if (drc_report, drc_log, route) != (None, None, None):
        figures = [(drc_report, "the report"), (drc_log, "the log"),
                   (route and route["detailedroute__route__drc_errors"], "the metrics")]
        print("  router DRC violations " +
              ", ".join(f"{count} in {source}" for count, source in figures if count is not None))

    # Give the estimate of the last step reached where sign-off figures are missing
    if signoff is None:
        for stage, step in (("globalroute", "5_1_grt"), ("cts", "4_1_cts")):
            path = logs / f"{step}.json"
            if path.is_file():
                keys = [f"{stage}__timing__setup__ws", f"{stage}__timing__hold__ws"]
                metrics = attempt(read_json, path, keys)
                if metrics is not None:
                    setup, hold = (metrics[key] for key in keys)
                    print(f"  estimate after {step} (not sign-off): worst setup slack "
                          f"{setup:.1f} ps, worst hold slack {hold:.1f} ps")
                    break

    # Apply the sign-off rules
    if clocks is not None:
        print("  clocks " + ", ".join(f"{name} {period:.0f} ps" for name, period in clocks))
        if clocks != [("clk", CLOCK_PERIOD_PS)]:
            failures.append(f"the layout is not timed with clk alone at {CLOCK_PERIOD_PS:.0f} ps")
    if signoff is not None:
        for (corner, side), slack in sorted(slacks.items()):
            # A slack that rounds to -0.0 is still negative
            if math.copysign(1.0, slack) < 0:
                failures.append(f"negative {side} slack {slack:.1f} ps at {corner}")
        if unrouted != 0:
            failures.append(f"{unrouted} nets without wires")
        if nets == 0:
            failures.append("no routed nets counted")
    if any(count for count in (drc_report, drc_log) if count is not None) or \
            (route is not None and route["detailedroute__route__drc_errors"]):
        failures.append("router DRC violations")
    if signoff is not None and final is not None:
        worst_setup = min(slacks[(c, "setup")] for c in CORNERS)
        worst_hold = min(slacks[(c, "hold")] for c in CORNERS)
        if abs(worst_setup - final["finish__timing__setup__ws"]) > 1.0 or \
                abs(worst_hold - final["finish__timing__hold__ws"]) > 1.0:
            failures.append("corner slacks disagree with the flow's worst slacks")
    return failures


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py FLOW_WORK_DIR TOP", file=sys.stderr)
        return 2
    work, top = Path(sys.argv[1]), sys.argv[2]
    failures = check(work, top)
    for failure in failures:
        print(f"pnr report: {top} FAILED: {failure}")
    if failures:
        return 1
    print(f"pnr report: {top} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
