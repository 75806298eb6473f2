#!/usr/bin/env python3
"""Coverage report of each build from its merged Verilator coverage data."""

import argparse
import collections
import os
import re
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, "py"))
import flist  # noqa: E402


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


def read_file_list(path, rtl):
    """RTL sources named by a file list, following nested lists."""
    try:
        sources = flist.read(path)
    except flist.FileListError as error:
        fail(str(error))
    return [source for source in sources if source.startswith(rtl)]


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


def read_exclusions(path, builds):
    """Each line: file, line or first-last, kind (line, branch, both or file), an optional
    build, the quoted text of the first line, and the reason."""
    rules = []
    sources = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(
                r'(\S+):(\d+)(?:-(\d+))?\s+(line|branch|both|file)(?:\s+(\w+))?'
                r'\s+"([^"]+)"\s+(.+)', text)
            if not match:
                fail(f"{path}:{number}: exclusion not parsed, or without its line's text "
                     f"or a reason: {text!r}")
            source, first = match.group(1), int(match.group(2))
            last = int(match.group(3) or first)
            build = match.group(5)
            if build is not None and build not in builds:
                fail(f"{path}:{number}: build {build} is not one of {', '.join(builds)}")

            # Check that the named line still holds the named text
            if source not in sources:
                if not os.path.isfile(source):
                    fail(f"{path}:{number}: {source} is missing")
                with open(source, encoding="utf-8") as rtl_file:
                    sources[source] = rtl_file.read().splitlines()
            lines = sources[source]
            if first > len(lines) or match.group(6) not in lines[first - 1]:
                fail(f"{path}:{number}: {source}:{first} does not hold {match.group(6)!r}, "
                     f"so the exclusion no longer names its code")
            rules.append({"file": source, "first": first, "last": last,
                          "kind": match.group(4), "build": build, "reason": match.group(7),
                          "used": collections.Counter(), "where": f"{path}:{number}"})
    return rules


def excluded(rules, build, kind, path, lines):
    for rule in rules:
        if rule["file"] != path or rule["kind"] not in (kind, "both"):
            continue
        if rule["build"] not in (None, build):
            continue
        if any(rule["first"] <= line <= rule["last"] for line in lines):
            rule["used"][build] += 1
            return True
    return False


def collect(build, points, rtl):
    """Sum each point of one build over instances and runs."""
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
            fail(f"build {build}: point of unknown type {kind!r} in {path}")
    for required in ("line", "branch"):
        if kinds[required] == 0:
            fail(f"build {build}: no {required} points in its data")
    return lines, branches, covers


def tabulate(build, lines, branches, rules, missed):
    """Line and branch table of one build; returns the table and the totals."""
    table = [f"Build {build}: line and branch coverage of the RTL",
             f"{'file':36} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
    total = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        hit_lines = 0
        all_lines = 0
        for line, entries in sorted(lines[path].items()):
            if excluded(rules, build, "line", path, [line]):
                continue
            # A line counts as covered only when every statement block on it ran
            per_key = collections.defaultdict(int)
            for key, count in entries:
                per_key[key] += count
            all_lines += 1
            if min(per_key.values()) > 0:
                hit_lines += 1
            else:
                missed.append(f"{build} line {path}:{line}")
        hit_branches = 0
        all_branches = 0
        for key, count in sorted(branches[path].items(), key=lambda item: int(item[0][0])):
            if excluded(rules, build, "branch", path, [int(key[0])]):
                continue
            all_branches += 1
            if count > 0:
                hit_branches += 1
            else:
                missed.append(f"{build} branch {path}:{key[0]} {key[2]}")
        total = [total[0] + hit_lines, total[1] + all_lines, total[2] + hit_branches,
                 total[3] + all_branches]
        table.append(f"{path:36} {hit_lines:>6}/{all_lines:<6} "
                     f"{percent(hit_lines, all_lines):>6} "
                     f"{hit_branches:>6}/{all_branches:<6} "
                     f"{percent(hit_branches, all_branches):>6}")
    if total[1] == 0 or total[3] == 0:
        fail(f"build {build}: no line or branch points under the RTL")
    table.append(f"{'total':36} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):>6} "
                 f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):>6}")
    return table, total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", nargs=3, action="append", required=True,
                        metavar=("NAME", "DATA", "FILES"),
                        help="a build's name, merged data and RTL file list")
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    names = [name for name, _, _ in args.build]
    if len(set(names)) != len(names):
        fail("a build is named twice")
    for path in [data for _, data, _ in args.build] + [args.exclusions]:
        if not os.path.isfile(path):
            fail(f"{path} is missing")
    rules = read_exclusions(args.exclusions, names)
    rtl = os.path.normpath(args.rtl) + os.sep

    report = []
    missed = []
    unseen = []
    totals = {}
    no_covers = []
    covers = collections.OrderedDict()
    for name, data, file_list in args.build:
        print(f"coverage: reading build {name} from {data}")
        lines, branches, build_covers = collect(name, read_points(data), rtl)
        if not build_covers:
            no_covers.append(name)
        for key, count in build_covers.items():
            covers.setdefault(key, collections.Counter())[name] += count

        # Every module of the build that holds procedural code must reach the data, or its
        # lines would go uncounted. Instances and continuous assignments get no points.
        for source in read_file_list(file_list, rtl):
            with open(source, encoding="utf-8") as handle:
                text = handle.read()
            counted = (re.search(r"^\s*module\b", text, re.M) and
                       re.search(r"\b(always\w*|initial|function)\b", text))
            if counted and source not in lines and source not in branches:
                file_rules = [rule for rule in rules if rule["kind"] == "file"
                              and rule["file"] == source and rule["build"] in (None, name)]
                for rule in file_rules:
                    rule["used"][name] += 1
                if not file_rules:
                    unseen.append(f"{name} {source}")

        table, total = tabulate(name, lines, branches, rules, missed)
        totals[name] = total
        report.extend(table)
        report.append("")

    report.append("Cover points")
    report.append(f"{'':>10}  " + "  ".join(f"{name:>8}" for name in names))
    zero = 0
    for (point, where), counts in covers.items():
        count = sum(counts.values())
        per_build = "  ".join(f"{counts[name] if name in counts else '-':>8}" for name in names)
        report.append(f"{count:>10}  {per_build}  {point}  {where}")
        if count == 0:
            zero += 1
    report.append(f"cover points hit: {len(covers) - zero}/{len(covers)}")

    report.append("")
    report.append("Modules with procedural code and no points in their build's data")
    report.extend(unseen if unseen else ["none"])

    report.append("")
    report.append("Exclusions")
    stale = 0
    for rule in rules:
        scope = rule["build"] or "every build"
        used = ", ".join(f"{name} {rule['used'][name]}" for name in names)
        report.append(f"{rule['file']}:{rule['first']}-{rule['last']} {rule['kind']}, "
                      f"{scope} (points {used}): {rule['reason']}")
        # A rule of one build must match in that build, any other in at least one
        if sum(rule["used"].values()) == 0:
            stale += 1
            report.append(f"    matches no point ({rule['where']})")
    if not rules:
        report.append("none")

    report.append("")
    report.append("Missed lines and branches")
    report.extend(missed if missed else ["none"])

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    for line in report:
        if line.startswith("Modules with procedural code"):
            break
        print(line)

    result = 0
    for name in names:
        total = totals[name]
        line_pct = 100.0 * total[0] / total[1]
        branch_pct = 100.0 * total[2] / total[3]
        print(f"coverage: build {name}, lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        if line_pct < args.line_min:
            print(f"coverage: build {name} lines {line_pct:.1f}% below {args.line_min}%")
            result = 1
        if branch_pct < args.branch_min:
            print(f"coverage: build {name} branches {branch_pct:.1f}% below {args.branch_min}%")
            result = 1
    if no_covers:
        print(f"coverage: no cover points in the data of build {', '.join(no_covers)}")
        result = 1
    if zero:
        print(f"coverage: {zero} cover points never hit")
        result = 1
    if unseen:
        print(f"coverage: {len(unseen)} modules of a build have no points: {', '.join(unseen)}")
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
