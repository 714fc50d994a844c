#!/usr/bin/env python3
"""Merge the Verilator coverage data of a test run and report it per RTL unit."""

import argparse
import collections
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "dv"))
from run_tests import read_known

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
BIN_LINE = re.compile(r"^coverage bin (\S+) (\d+)\s*$")
TOOK = re.compile(r"^(?:build|run) took ([\d.]+) s, processor ([\d.]+) s")


def read_runs(folder):
    """Data files of every Verilator run in a test run's results, the runs
    without one, the logs of the simulator's runs and the Verilator runs."""
    files, missing, logs, runs = [], [], [], set()
    with open(os.path.join(folder, "results.tsv")) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 4:
                continue
            name, sim, seed, outcome = fields[:4]
            if sim == "sim":
                logs.append(os.path.join(folder, name, f"sim-seed{seed}.log"))
                continue
            runs.add((name, int(seed)))
            path = os.path.join(folder, name, f"verilator-seed{seed}.dat")
            if os.path.exists(path):
                files.append(path)
            else:
                missing.append((name, int(seed), outcome))
    return files, missing, logs, runs


def took(log):
    """Wall-clock and processor seconds that the runner wrote at the end of a
    build or run log, or None."""
    found = None
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            for line in handle:
                match = TOOK.match(line)
                if match:
                    found = (float(match.group(1)), float(match.group(2)))
    return found


def read_cost(folder, runs):
    """Builds and Verilator runs of a test run: count, longest, wall-clock
    sum and processor sum, and the runs whose logs give no time."""
    builds, times, unknown = [], [], []
    build_folder = os.path.join(folder, "verilator-builds")
    if os.path.isdir(build_folder):
        for name in sorted(os.listdir(build_folder)):
            value = took(os.path.join(build_folder, name, "build.log"))
            if value:
                builds.append(value)
    for name, seed in sorted(runs):
        value = took(os.path.join(folder, name, f"verilator-seed{seed}.log"))
        if value:
            times.append(value)
        else:
            unknown.append(f"{name} seed {seed}")
    return builds, times, unknown


def cost_line(what, values):
    if not values:
        return f"{what}: none timed"
    return (f"{what}: {len(values)}, longest {max(v[0] for v in values) / 60:.1f} min, "
            f"wall-clock sum {sum(v[0] for v in values) / 60:.1f} min, "
            f"processor sum {sum(v[1] for v in values) / 60:.1f} min")


def read_list(path, first_only):
    """Verilator runs that a test list asks for, as (test, seed), and the tests
    that run in the simulator only. With first_only, only the first seed of
    each test is asked for."""
    runs, simulator_only = set(), []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) < 5 or fields[0] == "options":
                continue
            name, seeds, sims = fields[0], fields[3], fields[4]
            if sims == "both" or "verilator" in sims.split(","):
                listed = seeds.split(",")
                runs.update((name, int(seed)) for seed in (listed[:1] if first_only else listed))
            else:
                simulator_only.append(name)
    return runs, simulator_only


def read_bin_lines(log, bins):
    """Bin counts that the testbench printed at the end of a simulator run."""
    found = False
    with open(log, errors="replace") as handle:
        for line in handle:
            match = BIN_LINE.match(line)
            if match:
                bins[match.group(1)] += int(match.group(2))
                found = True
    return found


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            match = POINT.match(line)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def expand(lines):
    for part in lines.split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            yield from range(int(low), int(high or low) + 1)


def read_exclusions(path):
    """Entries: file, line or first-last, kind (line, branch, or branch:if,
    branch:else...), a text that the first line must hold, and the reason,
    separated by tabs. A range covers every point that starts in it."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0] if line.lstrip().startswith("#") else line
            if not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            span = fields[1].split("-") if len(fields) == 5 else []
            if len(span) not in (1, 2) or not all(part.isdigit() for part in span) \
                    or not fields[4].strip():
                raise ValueError(f"{path}:{number}: expected file, line, kind, text and reason")
            first, last = int(span[0]), int(span[-1])
            entries.append((fields[0], first, last, fields[2], fields[3], fields[4], number))
    return entries


def simulation_only(path):
    """Lines between `ifndef SYNTHESIS and its `endif, or after `else of an
    `ifdef SYNTHESIS: assertions, their check functions and the testbench's
    views, which synthesis drops."""
    lines, stack = set(), []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            word = line.strip().split()
            directive = word[0] if word else ""
            if directive in ("`ifdef", "`ifndef"):
                stack.append(directive == "`ifndef" and word[1:2] == ["SYNTHESIS"])
                if directive == "`ifdef" and word[1:2] == ["SYNTHESIS"]:
                    stack[-1] = "synthesis"
            elif directive == "`else" and stack:
                stack[-1] = True if stack[-1] == "synthesis" else False
            elif directive == "`endif" and stack:
                stack.pop()
            elif any(level is True for level in stack):
                lines.add(number)
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", action="append", required=True,
                        help="output folder of a test run, holding its results.tsv; "
                        "a run found in several folders needs data in one of them")
    parser.add_argument("--list", help="test list whose every Verilator run must have data")
    parser.add_argument("--seeds", choices=("all", "first"), default="all",
                        help="runs of the list asked for: every seed, or the first seed of each test")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--waived-bins", required=True, help="functional bins left unhit, with reasons")
    parser.add_argument("--out", required=True)
    parser.add_argument("--known", default="dv/known_issues.list",
                        help="known issues: a run that one excuses is noted without data, not failed")
    parser.add_argument("--rtl", default="rtl/")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    failures = []

    # A run rerun in another folder counts once any folder has its data.
    files, logs, runs = [], [], set()
    cost, missing_runs, with_data = [], [], set()
    for folder in args.run:
        if not os.path.exists(os.path.join(folder, "results.tsv")):
            print(f"error: {folder}/results.tsv not found: the tests have not been run with coverage")
            return 1
        run_files, missing, run_logs, run_names = read_runs(folder)
        files += run_files
        logs += run_logs
        runs |= run_names
        missing_runs += [(folder, run) for run in missing]
        with_data |= run_names - {(name, seed) for name, seed, _ in missing}
        builds, times, unknown = read_cost(folder, run_names)
        cost += [folder, "  " + cost_line("Verilator builds", builds),
                 "  " + cost_line("Verilator runs", times)]
        if unknown:
            cost.append("  runs without a time in their log: " + ", ".join(unknown))

    # A failing run stops at $fatal, before Verilator writes its data. A known
    # issue's failure is noted with the run, since its lines cannot count.
    known = read_known(args.known)
    notes = []
    for folder, (name, seed, outcome) in missing_runs:
        if (name, seed) in with_data:
            continue
        if outcome != "PASS" and any(item.matches(name, "verilator", seed, outcome)
                                     for item in known):
            notes.append(f"no coverage data from {name} seed {seed} ({outcome}), a known issue")
        else:
            failures.append(f"no coverage data from {name} seed {seed} ({outcome}) in {folder}")

    # Runs of the list that are not in the results
    if args.list:
        listed, simulator_only = read_list(args.list, args.seeds == "first")
        for name, seed in sorted(listed - runs):
            failures.append(f"{name} seed {seed} was not run with coverage")
        if args.seeds == "first":
            notes.append("the first seed of every test was asked for; other seeds are merged "
                         "where the run has them")
        if simulator_only:
            notes.append("run in the simulator only, so without line data: " +
                         ", ".join(simulator_only))
    if not files:
        print("error: no coverage data to merge")
        return 1

    merged = os.path.join(args.out, "merged.dat")
    code = subprocess.call(["verilator_coverage", "--write", merged] + files,
                           stdout=subprocess.DEVNULL)
    if code != 0 or not os.path.exists(merged):
        print(f"error: verilator_coverage could not merge the {len(files)} data files")
        return 1
    points = read_points(merged)
    if not points:
        print(f"error: {merged} holds no coverage point")
        return 1

    # Lines and branches of the RTL, each counted once over every instance.
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for log in logs:
        if not os.path.exists(log) or not read_bin_lines(log, bins):
            failures.append(f"no bin counts in {log}")
    for fields, count in points:
        kind = fields.get("t")
        source = os.path.relpath(fields.get("f", ""))
        if kind == "covergroup":
            bins[fields.get("h", "")] += count
        elif not source.startswith(args.rtl):
            continue
        elif kind == "line":
            for number in expand(fields.get("S", fields.get("l", ""))):
                lines[(source, number)] += count
        elif kind == "branch":
            branches[(source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count

    # Simulation-only code is not part of the design and stays out of the table
    simulation = {}
    for source in {key[0] for key in lines} | {key[0] for key in branches}:
        simulation[source] = simulation_only(source) if os.path.exists(source) else set()
    dropped = collections.Counter()
    for table in (lines, branches):
        for key in [key for key in table if key[1] in simulation[key[0]]]:
            dropped[key[0]] += 1
            del table[key]

    # Exclusions
    excluded_lines, excluded_branches = set(), set()
    texts = {}
    for source, number, last, kind, text, reason, entry in read_exclusions(args.exclusions):
        if source not in texts:
            texts[source] = open(source).read().splitlines() if os.path.exists(source) else []
        held = texts[source][number - 1] if number <= len(texts[source]) else ""
        if text not in held:
            failures.append(f"exclusion {entry}: {source}:{number} no longer holds '{text}'")
            continue
        if kind == "line":
            keys = [(source, line) for line in range(number, last + 1)
                    if lines.get((source, line)) == 0]
            excluded_lines.update(keys)
            matched = bool(keys)
        else:
            branch_kind = kind.partition(":")[2]
            keys = [key for key in branches if key[0] == source and number <= key[1] <= last
                    and branches[key] == 0 and (not branch_kind or key[3] == branch_kind)]
            excluded_branches.update(keys)
            matched = bool(keys)
        if not matched:
            failures.append(f"exclusion {entry}: {source}:{number} {kind} is covered or not a point")

    # TABLE
    # A file without points (structural code such as the top) still gets a row
    units = {key[0] for key in lines} | {key[0] for key in branches}
    for folder, _, names in os.walk(args.rtl):
        units.update(os.path.relpath(os.path.join(folder, name)) for name in names
                     if name.endswith(".sv"))
    units = sorted(units)
    rows, uncovered = [], []
    total = [0, 0, 0, 0, 0, 0]
    for unit in units:
        unit_lines = [key for key in lines if key[0] == unit and key not in excluded_lines]
        unit_branches = [key for key in branches if key[0] == unit and key not in excluded_branches]
        hit_lines = sum(1 for key in unit_lines if lines[key])
        hit_branches = sum(1 for key in unit_branches if branches[key])
        excluded = sum(1 for key in excluded_lines if key[0] == unit) + \
            sum(1 for key in excluded_branches if key[0] == unit)
        line_pct = 100.0 * hit_lines / len(unit_lines) if unit_lines else 100.0
        branch_pct = 100.0 * hit_branches / len(unit_branches) if unit_branches else 100.0
        low = line_pct < TARGET or branch_pct < TARGET
        rows.append((os.path.basename(unit)[:-3] if unit.endswith(".sv") else unit, hit_lines,
                     len(unit_lines), line_pct, hit_branches, len(unit_branches), branch_pct,
                     excluded, dropped[unit], "below 90%" if low else ""))
        if low:
            failures.append(f"{unit}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        total[0] += hit_lines
        total[1] += len(unit_lines)
        total[2] += hit_branches
        total[3] += len(unit_branches)
        total[4] += excluded
        total[5] += dropped[unit]
        uncovered += [f"{key[0]}:{key[1]} line" for key in sorted(unit_lines) if not lines[key]]
        uncovered += [f"{key[0]}:{key[1]} branch {key[3]} (column {key[2]})"
                      for key in sorted(unit_branches) if not branches[key]]

    header = ("unit", "lines", "of", "%", "branches", "of", "%", "excluded", "sim only", "")
    table = [f"{header[0]:<24} {header[1]:>6} {header[2]:>6} {header[3]:>6} {header[4]:>8} "
             f"{header[5]:>6} {header[6]:>6} {header[7]:>8} {header[8]:>8}"]
    for row in rows:
        line_pct = f"{row[3]:.1f}" if row[2] else "-"
        branch_pct = f"{row[6]:.1f}" if row[5] else "-"
        table.append(f"{row[0]:<24} {row[1]:>6} {row[2]:>6} {line_pct:>6} {row[4]:>8} "
                     f"{row[5]:>6} {branch_pct:>6} {row[7]:>8} {row[8]:>8}  {row[9]}".rstrip())
    line_all = 100.0 * total[0] / total[1] if total[1] else 0.0
    branch_all = 100.0 * total[2] / total[3] if total[3] else 0.0
    table.append(f"{'all':<24} {total[0]:>6} {total[1]:>6} {line_all:>6.1f} {total[2]:>8} "
                 f"{total[3]:>6} {branch_all:>6.1f} {total[4]:>8} {total[5]:>8}")

    # FUNCTIONAL BINS
    waived = {}
    with open(args.waived_bins) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip() if line.lstrip().startswith("#") else line.strip()
            if text:
                name, _, reason = text.partition("\t")
                if not reason.strip():
                    failures.append(f"{args.waived_bins}:{number}: a bin needs a reason")
                waived[name.strip()] = reason.strip()
    functional = []
    for name in sorted(bins):
        if bins[name]:
            functional.append(f"{bins[name]:>10}  {name}")
        elif name in waived:
            functional.append(f"{'waived':>10}  {name}: {waived[name]}")
        else:
            functional.append(f"{'UNHIT':>10}  {name}")
            failures.append(f"functional bin {name} not hit")
    for name in sorted(set(waived) - set(bins)):
        failures.append(f"waived bin {name} is not a bin of the data")
    for name in sorted(name for name in waived if bins.get(name)):
        failures.append(f"waived bin {name} is hit: its line can go")
    if not bins:
        failures.append("the data holds no covergroup bin")

    report = ["LINE AND BRANCH COVERAGE PER UNIT",
              f"{len(files)} data files, {len(logs)} simulator logs", ""] + table + \
        ["", "FUNCTIONAL COVERAGE", f"{sum(1 for n in bins if bins[n])} of {len(bins)} bins hit", ""] + \
        functional + ["", "COST"] + cost + ["", "NOTES"] + (notes or ["none"]) + \
        ["", "FAILURES"] + (failures or ["none"])
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")
    print("\n".join(report))
    print(f"uncovered points: {os.path.join(args.out, 'uncovered.txt')}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
