#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree and run the row's test.

The faults of the table are deliberate test bugs. Each is applied to a copy of
the tree, never to the tree itself."""

import argparse
import concurrent.futures
import glob
import gzip
import os
import re
import shutil
import subprocess
import sys
import time

HEADER = ["id", "file", "line", "old", "new", "test"]
RUNNER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "dv", "run_tests.py")
MAX_WAIVED = 2  # in the whole table
WINDOW = 100
VERDICT = re.compile(r"^\s*\d+ passed, (\d+) failed\s*$")
# The make include gives the simulator's form of a failed assertion.
FAILED = re.compile(os.environ.get("HEM_SIM_FAILED") or "(?!)")

# FOLDERS
# A killed row keeps only its logs and verdicts, and any other row also its
# copy of the tree, to rerun it by hand. A log over COMPRESS_ABOVE bytes is
# compressed once the verdict is out, because a fault that fails an assertion
# in every cycle can leave a log of 2 GB.
KEPT = ("test.log", "results.tsv", "verdict.tsv", "build")
COMPRESS_ABOVE = 2**20


def read_table(path):
    with open(path) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle
                if line.strip() and not line.startswith("#")]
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


def find_line(lines, row):
    """Index of the row's old text: at its line, else the nearest copy within
    WINDOW lines of it, since edits above a drawn line move it. None when the
    text is not there."""
    drawn = int(row[2]) - 1
    places = [number for number in range(max(0, drawn - WINDOW), min(len(lines), drawn + WINDOW + 1))
              if lines[number].strip() == row[3]]
    if not places:
        return None
    return min(places, key=lambda number: abs(number - drawn))


def apply(dest, row):
    path = os.path.join(dest, row[1])
    if not os.path.exists(path):
        return "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        return f"line gone (its text is not within {WINDOW} lines of line {row[2]})"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row[4]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def one_seed(dest, test, seed):
    """Keep only the given seed of the test in the copy's test list."""
    path = os.path.join(dest, "dv", "tests.list")
    with open(path) as handle:
        lines = handle.read().split("\n")
    for index, line in enumerate(lines):
        fields = line.split("#", 1)[0].split()
        if len(fields) >= 4 and fields[0] == test:
            if seed not in fields[3].split(","):
                return f"seed {seed} is not a seed of {test}"
            lines[index] = line.replace(fields[3], seed, 1)
            break
    else:
        return f"{test} is not in the test list"
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def line_present(root, row):
    path = os.path.join(root, row[1])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        return find_line(handle.read().split("\n"), row) is not None


def check_lines(root, table, rows, renumber):
    """Report every row whose text is not at its line. With renumber, move the
    row's line number to where its text is now."""
    moved, gone = {}, []
    for row in rows:
        path = os.path.join(root, row[1])
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        index = find_line(lines, row)
        if index is None:
            gone.append(row[0])
            print(f"{row[0]:<5} line gone: {row[1]}:{row[2]}")
        elif index + 1 != int(row[2]):
            moved[row[0]] = str(index + 1)
            print(f"{row[0]:<5} moved: {row[1]}:{row[2]} is now line {index + 1}")
    if renumber and moved:
        with open(table) as handle:
            text = handle.read().split("\n")
        for number, line in enumerate(text):
            fields = line.split("\t")
            if not line.startswith("#") and fields[0] in moved:
                fields[2] = moved[fields[0]]
                text[number] = "\t".join(fields)
        with open(table, "w") as handle:
            handle.write("\n".join(text))
        print(f"{len(moved)} line numbers updated in {table}")
    print(f"{len(rows)} rows, {len(moved)} moved, {len(gone)} gone")
    return 1 if gone else 0


def run_mutant(root, out, row, jobs, keep):
    start = time.monotonic()
    # A row shown equivalent is not run, since no test can tell it apart. Its
    # line is still looked up, so that a row whose line is gone is reported.
    if len(row) > 6 and row[6].startswith("equivalent:"):
        if not line_present(root, row):
            return row[0], "not run", "line gone", time.monotonic() - start
        return row[0], "equivalent", row[6].split(":", 1)[1].strip(), time.monotonic() - start
    verdict, detail = decide(root, out, row, jobs)
    dest = os.path.join(out, row[0])
    try:
        with open(os.path.join(dest, "verdict.tsv"), "w") as handle:
            handle.write(f"{row[0]}\t{verdict}\t{detail}\n")
        tidy(dest, keep or verdict != "killed")
    except OSError as error:
        detail += f"; its folder was not tidied ({error})"
    return row[0], verdict, detail, time.monotonic() - start


def tidy(dest, keep_tree):
    """Compress the large logs of a mutant's folder and, unless keep_tree,
    delete its copy of the tree."""
    for log in glob.glob(os.path.join(dest, "**", "*.log"), recursive=True):
        if os.path.getsize(log) > COMPRESS_ABOVE:
            try:
                with open(log, "rb") as source, gzip.open(log + ".gz", "wb", compresslevel=1) as target:
                    shutil.copyfileobj(source, target, 2**20)
            except OSError:
                if os.path.exists(log + ".gz"):
                    os.remove(log + ".gz")
                raise
            os.remove(log)
    if keep_tree:
        return
    for name in os.listdir(dest):
        if name in KEPT:
            continue
        path = os.path.join(dest, name)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path)
        else:
            os.remove(path)


def decide(root, out, row, jobs):
    ident, test = row[0], row[5]
    dest = os.path.join(out, ident)
    copy_tree(root, dest)
    problem = apply(dest, row)
    if problem:
        return "not run", problem
    if test == "-":
        return "not run", "no test named for this unit"
    # A row names one run as test/seed, or every seed of a test by its name.
    if "/" in test:
        test, seed = test.split("/", 1)
        problem = one_seed(dest, test, seed)
        if problem:
            return "not run", problem
    results = os.path.join(dest, "results.tsv")
    log = os.path.join(dest, "test.log")
    with open(log, "w") as handle:
        subprocess.run([sys.executable, RUNNER, "--root", dest, "--known", "/dev/null",
                        "--only", test, "--simulator", "sim",
                        "--out", os.path.join(dest, "build", "test"),
                        "--jobs", str(jobs), "--results", results],
                       stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    if not os.path.exists(results):
        return "not decided", f"the runner wrote no results, see {log}"
    with open(results) as handle:
        outcomes = [line.rstrip("\n").split("\t")[3] for line in handle if line.strip()]
    # A failed check, assertion or cycle watchdog kills. A build error, a
    # wall-clock time-out or a crash decides nothing, and neither does a failed
    # run whose log shows no failed check or assertion.
    if "FAIL" in outcomes:
        shown = [path for path in glob.glob(os.path.join(dest, "build", "test", "*", "sim-seed*.log"))
                 if failure_shown(path)]
        if shown:
            return "killed", f"{outcomes.count('FAIL')} of {len(outcomes)} runs failed"
        return "not decided", "a run failed with no failed check or assertion in its log"
    if outcomes and all(outcome == "PASS" for outcome in outcomes):
        return "survived", f"{len(outcomes)} runs passed"
    others = sorted(set(outcome for outcome in outcomes if outcome != "PASS"))
    return "not decided", ", ".join(others) or "no run"


def failure_shown(log):
    """A testbench verdict with failed checks, or a failed assertion or stop."""
    with open(log, errors="replace") as handle:
        for line in handle:
            match = VERDICT.match(line)
            if match and int(match.group(1)) > 0 or FAILED.search(line):
                return True
    return False


def makespan(times, workers):
    """Wall time of the runs on a number of workers, longest first."""
    loads = [0.0] * workers
    for elapsed in sorted(times, reverse=True):
        loads[loads.index(min(loads))] += elapsed
    return max(loads)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="scripts/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--only", action="append", help="run only these mutant ids")
    parser.add_argument("--parallel", type=int, default=os.cpu_count() or 1,
                        help="mutants run at once, one simulator run each")
    parser.add_argument("--results", help="write one line per mutant: id, verdict, seconds, detail")
    parser.add_argument("--test", help="run the rows against this run (test/seed) instead of their own")
    parser.add_argument("--keep-trees", action="store_true",
                        help="keep the copy of the tree of every row, killed rows too")
    parser.add_argument("--check", action="store_true",
                        help="only check that every row's text is at its line")
    parser.add_argument("--renumber", action="store_true",
                        help="with --check, update the line of every row that moved")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    if not args.check and not os.environ.get("HEM_SIM_FAILED"):
        print("error: HEM_SIM_FAILED is not set (the make include gives it)")
        return 1
    try:
        rows = read_table(os.path.join(root, args.table))
    except (OSError, ValueError) as error:
        print(f"error: {error}")
        return 1
    if args.check:
        return check_lines(root, os.path.join(root, args.table), rows, args.renumber)
    table_rows = rows
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    if not rows:
        print("error: no mutant to run")
        return 1
    if args.test:
        rows = [row[:5] + [args.test] + row[6:] for row in rows]

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    # An optional seventh column says why a row may survive: "equivalent:"
    # and the reason (or the proof) for a fault that no test can see, or
    # "waived:" and the reason for one that is let stand.
    notes = {row[0]: row[6] if len(row) > 6 else "" for row in rows}
    bad = [ident for ident, note in notes.items()
           if note and not note.startswith(("equivalent:", "waived:"))]
    if bad:
        print(f"error: a note starts with neither equivalent: nor waived: ({', '.join(bad)})")
        return 1
    waived = [row[0] for row in table_rows if len(row) > 6 and row[6].startswith("waived:")]
    counts = {}
    times = []
    lines = []
    # Rows start longest first, by their times in the last results file, and
    # rows not timed there first of all.
    last = {}
    if args.results and os.path.exists(args.results):
        with open(args.results) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 3:
                    last[fields[0]] = float(fields[2])
    rows.sort(key=lambda row: -last.get(row[0], float("inf")))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        futures = [pool.submit(run_mutant, root, out, row, 1, args.keep_trees) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            ident, verdict, detail, elapsed = future.result()
            note = notes[ident]
            if verdict == "survived" and note.startswith("waived:"):
                verdict = note.split(":", 1)[0]
                detail = note.split(":", 1)[1].strip()
            elif verdict == "killed" and note:
                detail += f"; the row's note no longer holds ({note.split(':', 1)[0]})"
            counts[verdict] = counts.get(verdict, 0) + 1
            times.append(elapsed)
            lines.append((ident, verdict, elapsed, detail))
            print(f"{ident:<5} {verdict:<12} ({elapsed:.1f} s) {detail}", flush=True)

    # Verdicts per unit, for the results table of the README.
    units = {}
    files = {row[0]: row[1] for row in rows}
    for ident, verdict, _, _ in lines:
        unit = os.path.basename(files[ident]).removesuffix(".sv")
        units.setdefault(unit, {})
        units[unit][verdict] = units[unit].get(verdict, 0) + 1
    columns = ["killed", "survived", "equivalent", "waived"]
    print(f"{'unit':<22} {'rows':>4} " + " ".join(f"{name:>10}" for name in columns) + " other")
    for unit in sorted(units):
        tally = units[unit]
        other = sum(count for verdict, count in tally.items() if verdict not in columns)
        print(f"{unit:<22} {sum(tally.values()):>4} "
              + " ".join(f"{tally.get(name, 0):>10}" for name in columns) + f" {other:>5}")

    if args.results:
        with open(args.results, "w") as handle:
            for ident, verdict, elapsed, detail in sorted(lines):
                handle.write(f"{ident}\t{verdict}\t{elapsed:.1f}\t{detail}\n")
    shown = ["killed", "survived", "equivalent", "waived"]
    shown += sorted(verdict for verdict in counts if verdict not in shown)
    print(", ".join(f"{counts.get(verdict, 0)} {verdict}" for verdict in shown))
    print(f"run time: {sum(times):.0f} s in all, {makespan(times, args.parallel):.0f} s on "
          f"{args.parallel} jobs, an estimated {makespan(times, 8):.0f} s on 8")
    failing = counts.get("survived", 0) + counts.get("not decided", 0) + counts.get("not run", 0)
    if len(waived) > MAX_WAIVED:
        print(f"error: {len(waived)} rows are waived ({', '.join(waived)}), at most {MAX_WAIVED} may be")
        failing += 1
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
