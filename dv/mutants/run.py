#!/usr/bin/env python3
"""Mutant runs"""

import argparse
import concurrent.futures
import glob
import os
import shutil
import signal
import subprocess
import sys
import time

COLUMNS = ["id", "file", "line", "old", "new", "unit", "part", "operator", "test"]
WAIVER_COLUMNS = ["id", "reason"]
MAX_WAIVERS = 2

# Folders of the tree that a test needs, copied for each run
TREE = ["Makefile", "tools", "rtl", "dv", "model", "sw", "syn", "doc"]

# A mutant's test gets this many times its clean run time, and at least the floor
# A mutant that stalls the PQ engine's output runs pq-random to its cycle watchdog, some four
# times its clean run, and took over 120 s with every core busy, so the floor leaves room for it.
TIMEOUT_FACTOR = 5
TIMEOUT_FLOOR = 300


def read_rows(path, columns):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields == columns:
                continue
            if len(fields) != len(columns):
                raise ValueError(f"{path}:{number}: {len(fields)} fields where {len(columns)} are due")
            rows.append(dict(zip(columns, fields)))
    return rows


def copy_tree(root, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for name in TREE:
        source = os.path.join(root, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, name), ignore=shutil.ignore_patterns("build"))
        elif os.path.exists(source):
            shutil.copy2(source, os.path.join(target, name))


def folded(text):
    """The line with its white space folded, as the formatter may realign it."""
    return " ".join(text.split())


def apply_mutant(tree, row):
    """Plant the mutant in the copy; return the line it went to, or None."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    old = folded(row["old"])
    if not (0 < number <= len(lines) and folded(lines[number - 1]) == old):
        # Follow a line that has moved or been reformatted, if it is still there once
        matches = [index + 1 for index, text in enumerate(lines) if folded(text) == old]
        if len(matches) != 1:
            return None
        number = matches[0]
    lines[number - 1] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return number


def run_test(tree, test, venv, timeout, log_path):
    """Run one make target in a tree; return (outcome, seconds)."""
    build = os.path.join(tree, "build")
    command = ["make", "--no-print-directory", "-s", test, f"BUILD={build}", f"VENV={venv}"]
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.monotonic() - start
    seconds = time.monotonic() - start
    if status == 0:
        return "passed", seconds

    # Tell a failed check from a build that never ran
    outcomes = [open(path, encoding="ascii").read().strip()
                for path in glob.glob(os.path.join(build, "**", "sim.outcome"), recursive=True)]
    if "refused" in outcomes:
        return "build-error", seconds
    if outcomes and all(outcome == "ran" for outcome in outcomes):
        return "failed", seconds
    return "error", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", nargs="+", default=["dv/mutants/mutants.tsv"],
                        help="mutant tables, run together")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--build", default="build/mutants", help="folder for the copies")
    parser.add_argument("--venv", default="build/venv", help="Python environment of the tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*", help="run these mutant ids alone")
    args = parser.parse_args()
    root = os.getcwd()
    build = os.path.abspath(args.build)
    venv = os.path.abspath(args.venv)

    try:
        rows = []
        for table in args.table:
            for row in read_rows(table, COLUMNS):
                row["table"] = table
                rows.append(row)
        waivers = {row["id"]: row["reason"] for row in read_rows(args.waivers, WAIVER_COLUMNS)}
    except (OSError, ValueError) as error:
        print(f"mutants: FAILED: {error}")
        return 1
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        print("mutants: FAILED: an id appears twice in the tables")
        return 1
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("mutants: FAILED: no mutants to run")
        return 1
    if len(waivers) > MAX_WAIVERS or any(not reason.strip() for reason in waivers.values()):
        print(f"mutants: FAILED: at most {MAX_WAIVERS} waivers, each with a reason")
        return 1
    print(f"mutants: {len(rows)} mutants from {' '.join(args.table)}, {len(waivers)} waived, "
          f"{args.jobs} at a time")

    # Run each test once on a clean copy, to time it and to see that it passes
    tests = sorted({row["test"] for row in rows})
    timeouts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test in tests:
            tree = os.path.join(build, "clean", test)
            copy_tree(root, tree)
            log = os.path.join(build, "clean", f"{test}.log")
            futures[pool.submit(run_test, tree, test, venv, None, log)] = test
        clean_failures = []
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            outcome, seconds = future.result()
            print(f"mutants: clean run of {test}: {outcome} in {seconds:.0f} s")
            if outcome != "passed":
                clean_failures.append(test)
            timeouts[test] = max(TIMEOUT_FLOOR, TIMEOUT_FACTOR * seconds)
    if clean_failures:
        print(f"mutants: FAILED: the clean tree fails {' '.join(sorted(clean_failures))}, "
              "so their mutants cannot be judged")
        return 1

    # Run the mutants
    def run_mutant(row):
        folder = os.path.join(build, row["id"])
        tree = os.path.join(folder, "tree")
        copy_tree(root, tree)
        line = apply_mutant(tree, row)
        if line is None:
            return row, "line-gone", 0.0, None
        outcome, seconds = run_test(tree, row["test"], venv, timeouts[row["test"]],
                                    os.path.join(folder, "test.log"))
        return row, outcome, seconds, line

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, seconds, line = future.result()
            verdict = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
            if verdict == "survived" and row["id"] in waivers:
                verdict = "waived"
            moved = f" (now line {line})" if line and line != int(row["line"]) else ""
            print(f"mutants: {row['id']} {row['file']}:{row['line']}{moved} "
                  f"{row['operator']} by {row['test']}: {verdict} in {seconds:.0f} s")
            results.append((row, verdict, seconds))

    # Write and print the results
    results.sort(key=lambda result: result[0]["id"])
    with open(os.path.join(build, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("id\tunit\tpart\ttest\tresult\tseconds\n")
        for row, verdict, seconds in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['part']}\t{row['test']}\t"
                         f"{verdict}\t{seconds:.0f}\n")
    for table in args.table:
        counts = {}
        for row, verdict, _ in results:
            if row["table"] == table:
                counts[verdict] = counts.get(verdict, 0) + 1
        print(f"mutants: {table}: " +
              ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    for row, verdict, _ in results:
        if verdict not in ("killed", "waived"):
            print(f"mutants: {verdict}: {row['id']} {row['file']}:{row['line']} "
                  f"{row['old'].strip()} -> {row['new'].strip()}")
    passed = sum(1 for _, verdict, _ in results if verdict in ("killed", "waived"))
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
