#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree and run the row's test."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

HEADER = ["id", "file", "line", "old", "new", "test"]
RUNNER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "dv", "run_tests.py")
MAX_WAIVED = 2


def read_table(path):
    with open(path) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    if not rows or rows[0][:len(HEADER)] != HEADER:
        raise ValueError(f"{path}: first line is not the header {' '.join(HEADER)}")
    for row in rows[1:]:
        if len(row) < len(HEADER):
            raise ValueError(f"{path}: row {row[0]} has {len(row)} fields")
    return rows[1:]


def copy_tree(root, dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    ignore = shutil.ignore_patterns(".git", "build", "__pycache__")
    shutil.copytree(root, dest, ignore=ignore, symlinks=True)


def apply(dest, row):
    path = os.path.join(dest, row[1])
    if not os.path.exists(path):
        return "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    # Edits above a drawn line move it, so the line is found by its text,
    # nearest to where it was drawn.
    places = [number for number, line in enumerate(lines) if line.strip() == row[3]]
    if not places:
        return "line gone"
    index = min(places, key=lambda number: abs(number - (int(row[2]) - 1)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row[4]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def run_mutant(root, out, row, jobs):
    ident, test = row[0], row[5]
    dest = os.path.join(out, ident)
    copy_tree(root, dest)
    problem = apply(dest, row)
    if problem:
        return ident, "not run", problem
    if test == "-":
        return ident, "not run", "no test named for this unit"
    results = os.path.join(dest, "results.tsv")
    log = os.path.join(dest, "test.log")
    with open(log, "w") as handle:
        subprocess.run([sys.executable, RUNNER, "--root", dest, "--known", "/dev/null",
                        "--only", test, "--simulator", "sim",
                        "--out", os.path.join(dest, "build", "test"),
                        "--jobs", str(jobs), "--results", results],
                       stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    if not os.path.exists(results):
        return ident, "not decided", f"the runner wrote no results, see {log}"
    with open(results) as handle:
        outcomes = [line.rstrip("\n").split("\t")[3] for line in handle if line.strip()]
    # A failed check, assertion or cycle watchdog kills. A build error, a
    # wall-clock time-out or a crash decides nothing.
    if "FAIL" in outcomes:
        return ident, "killed", f"{outcomes.count('FAIL')} of {len(outcomes)} runs failed"
    if outcomes and all(outcome == "PASS" for outcome in outcomes):
        return ident, "survived", f"{len(outcomes)} runs passed"
    others = sorted(set(outcome for outcome in outcomes if outcome != "PASS"))
    return ident, "not decided", ", ".join(others) or "no run"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="scripts/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--only", action="append", help="run only these mutant ids")
    parser.add_argument("--parallel", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    try:
        rows = read_table(os.path.join(root, args.table))
    except (OSError, ValueError) as error:
        print(f"error: {error}")
        return 1
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    if not rows:
        print("error: no mutant to run")
        return 1

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    # An optional seventh column gives the reason a survivor is waived.
    notes = {row[0]: row[6] if len(row) > 6 else "" for row in rows}
    jobs = max(1, (os.cpu_count() or 2) // args.parallel)
    counts = {}
    waived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        futures = [pool.submit(run_mutant, root, out, row, jobs) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            ident, verdict, detail = future.result()
            if verdict == "survived" and notes[ident]:
                verdict = "survived, waived"
                detail = notes[ident]
                waived += 1
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"{ident:<5} {verdict:<16} {detail}", flush=True)

    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    failing = counts.get("survived", 0) + counts.get("not decided", 0) + counts.get("not run", 0)
    if waived > MAX_WAIVED:
        print(f"error: {waived} survivors are waived, at most {MAX_WAIVED} may be")
        failing += 1
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
