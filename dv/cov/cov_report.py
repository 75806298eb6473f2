#!/usr/bin/env python3
"""Coverage report from merged Verilator coverage data."""

import argparse
import collections
import os
import re
import sys


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_points(path):
    """Parse every point of a Verilator coverage data file."""
    points = []
    with open(path, encoding="latin-1") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path} does not start with a coverage header")
        for number, line in enumerate(handle, start=2):
            line = line.rstrip("\n")
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                fail(f"{path}:{number}: line not parsed: {line[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                name, sep, value = item.partition("\x02")
                if not sep:
                    fail(f"{path}:{number}: field not parsed: {item!r}")
                fields[name] = value
            for name in ("t", "f", "l"):
                if name not in fields:
                    fail(f"{path}:{number}: point without field {name}")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage points")
    return points


def line_span(text):
    """Source lines of a point's S field, such as 12,14-16."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            fail(f"source line list not parsed: {text!r}")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """Each line: file, line or first-last, kind (line, branch or both), the
    quoted text of the first line, and the reason."""
    rules = []
    sources = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(
                r'(\S+):(\d+)(?:-(\d+))?\s+(line|branch|both)\s+"([^"]+)"\s+(.+)', text)
            if not match:
                fail(f"{path}:{number}: exclusion not parsed, or without its line's text "
                     f"or a reason: {text!r}")
            source, first = match.group(1), int(match.group(2))
            last = int(match.group(3) or first)

            # Check that the named line still holds the named text
            if source not in sources:
                if not os.path.isfile(source):
                    fail(f"{path}:{number}: {source} is missing")
                with open(source, encoding="utf-8") as rtl_file:
                    sources[source] = rtl_file.read().splitlines()
            lines = sources[source]
            if first > len(lines) or match.group(5) not in lines[first - 1]:
                fail(f"{path}:{number}: {source}:{first} does not hold {match.group(5)!r}, "
                     f"so the exclusion no longer names its code")
            rules.append({"file": source, "first": first, "last": last,
                          "kind": match.group(4), "reason": match.group(6), "used": 0,
                          "where": f"{path}:{number}"})
    return rules


def excluded(rules, kind, path, lines):
    for rule in rules:
        if rule["file"] != path or rule["kind"] not in (kind, "both"):
            continue
        if any(rule["first"] <= line <= rule["last"] for line in lines):
            rule["used"] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    for path in (args.data, args.exclusions):
        if not os.path.isfile(path):
            fail(f"{path} is missing")
    print(f"coverage: reading {args.data}")
    points = read_points(args.data)
    rules = read_exclusions(args.exclusions)
    rtl = os.path.normpath(args.rtl) + os.sep

    # Sum each point over instances and runs
    lines = collections.defaultdict(lambda: collections.defaultdict(list))
    branches = collections.defaultdict(dict)
    covers = collections.OrderedDict()
    kinds = collections.Counter()
    for fields, count in points:
        kind = fields["t"]
        path = os.path.normpath(fields["f"])
        kinds[kind] += 1
        if kind in ("user", "covergroup"):
            # A cover property counts over every testbench that holds its module
            if kind == "user":
                name = fields.get("h", fields.get("o", "?")).split(".")[-1]
            else:
                name = fields.get("h", "?")
            where = f"{path}:{fields['l']}"
            covers.setdefault((name, where), 0)
            covers[(name, where)] += count
            continue
        if not path.startswith(rtl):
            continue
        if kind == "line":
            key = (fields["l"], fields.get("n", ""), fields.get("o", ""))
            span = line_span(fields.get("S", fields["l"]))
            for line in span:
                lines[path][line].append((key, count))
        elif kind == "branch":
            key = (fields["l"], fields.get("n", ""), fields.get("o", ""))
            branches[path][key] = branches[path].get(key, 0) + count
        elif kind not in ("toggle", "expr", "fsm_state", "fsm_arc"):
            fail(f"point of unknown type {kind!r} in {path}")
    for required in ("line", "branch"):
        if kinds[required] == 0:
            fail(f"no {required} points in {args.data}")

    report = []
    missed = []
    report.append("Line and branch coverage of the RTL")
    report.append(f"{'file':36} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        hit_lines = 0
        all_lines = 0
        for line, entries in sorted(lines[path].items()):
            if excluded(rules, "line", path, [line]):
                continue
            # A line counts as covered only when every statement block on it ran
            per_key = collections.defaultdict(int)
            for key, count in entries:
                per_key[key] += count
            all_lines += 1
            if min(per_key.values()) > 0:
                hit_lines += 1
            else:
                missed.append(f"line {path}:{line}")
        hit_branches = 0
        all_branches = 0
        for key, count in sorted(branches[path].items(), key=lambda item: int(item[0][0])):
            if excluded(rules, "branch", path, [int(key[0])]):
                continue
            all_branches += 1
            if count > 0:
                hit_branches += 1
            else:
                missed.append(f"branch {path}:{key[0]} {key[2]}")
        total = [total[0] + hit_lines, total[1] + all_lines, total[2] + hit_branches,
                 total[3] + all_branches]
        report.append(f"{path:36} {hit_lines:>6}/{all_lines:<6} {percent(hit_lines, all_lines):>6} "
                      f"{hit_branches:>6}/{all_branches:<6} {percent(hit_branches, all_branches):>6}")
    if total[1] == 0 or total[3] == 0:
        fail(f"no line or branch points under {args.rtl}")
    report.append(f"{'total':36} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):>6} "
                  f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):>6}")

    report.append("")
    report.append("Cover points")
    zero = 0
    for (name, where), count in covers.items():
        report.append(f"{count:>10}  {name}  {where}")
        if count == 0:
            zero += 1
    report.append(f"cover points hit: {len(covers) - zero}/{len(covers)}")

    report.append("")
    report.append("Exclusions")
    stale = 0
    for rule in rules:
        report.append(f"{rule['file']}:{rule['first']}-{rule['last']} {rule['kind']} "
                      f"({rule['used']} points): {rule['reason']}")
        if rule["used"] == 0:
            stale += 1
    if not rules:
        report.append("none")

    report.append("")
    report.append("Missed lines and branches")
    report.extend(missed if missed else ["none"])

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    for line in report:
        if line == "Exclusions":
            break
        print(line)

    line_pct = 100.0 * total[0] / total[1]
    branch_pct = 100.0 * total[2] / total[3]
    result = 0
    if line_pct < args.line_min:
        print(f"coverage: lines {line_pct:.1f}% below {args.line_min}%")
        result = 1
    if branch_pct < args.branch_min:
        print(f"coverage: branches {branch_pct:.1f}% below {args.branch_min}%")
        result = 1
    if not covers:
        print("coverage: no cover points in the data")
        result = 1
    if zero:
        print(f"coverage: {zero} cover points never hit")
        result = 1
    if stale:
        print(f"coverage: {stale} exclusions match no point")
        result = 1
    print("coverage: " + ("passed" if result == 0 else "FAILED"))
    return result


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


if __name__ == "__main__":
    sys.exit(main())
