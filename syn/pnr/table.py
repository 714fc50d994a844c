#!/usr/bin/env python3
"""Gather the layout reports of each target into one table, and fail on a miss."""

import argparse
import os
import re
import sys

SECTIONS = {
    "setup WC": ["worst_slack", "tns", "internal_worst_slack", "internal_start", "internal_end"]
    + [f"{kind}_{figure}" for kind in ("failing", "pass_through", "input_to_storage",
                                       "storage_to_output", "storage_to_storage")
       for figure in ("endpoints", "worst_slack")],
    "setup BC": ["worst_slack", "tns"],
    "hold WC": ["worst_slack", "tns"],
    "hold BC": ["worst_slack", "tns"],
    "route": ["unrouted_nets"],
    "area": ["core_area", "cell_area", "macro_area", "utilization"],
    "counts": ["cells", "macros"],
}
COLUMNS = [
    ("target", "Target"),
    ("make target", "Make target"),
    ("rtl commit", "RTL commit"),
    ("setup WC worst_slack", "Setup WNS WC (ps)"),
    ("setup WC tns", "Setup TNS WC (ps)"),
    ("setup WC internal_worst_slack", "Setup WNS WC inside (ps)"),
    ("setup WC failing_endpoints", "Failing endpoints"),
    ("setup WC pass_through_endpoints", "Pass-through"),
    ("setup BC worst_slack", "Setup WNS BC (ps)"),
    ("hold WC worst_slack", "Hold WNS WC (ps)"),
    ("hold BC worst_slack", "Hold WNS BC (ps)"),
    ("area core_area", "Core area (um2)"),
    ("area cell_area", "Cell area (um2)"),
    ("area utilization", "Utilization (%)"),
    ("counts cells", "Cells"),
    ("counts macros", "Macros"),
    ("route violations", "Route DRC"),
    ("route unrouted_nets", "Unrouted nets"),
    ("run minutes", "Run time (min)"),
    ("peak memory", "Peak memory (GB)"),
    ("result", "Result"),
]
# The release gate: no negative slack of either check at either corner, no
# routing violation and no unrouted net.
SLACKS = ["setup WC worst_slack", "setup BC worst_slack", "hold WC worst_slack",
          "hold BC worst_slack"]
COUNTS = ["route violations", "route unrouted_nets"]
VIOLATIONS = re.compile(r"Number of violations\s*=\s*(\d+)")
ELAPSED = re.compile(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


def read_summary(path):
    figures = {}
    section = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line:
                continue
            if line.startswith("== "):
                section = line[3:]
                if section not in SECTIONS:
                    raise ValueError(f"{path}:{number}: unknown section '{section}'")
                continue
            fields = line.split()
            if section is None or len(fields) != 2 or fields[0] not in SECTIONS[section]:
                raise ValueError(f"{path}:{number}: line not understood: {line}")
            figures[f"{section} {fields[0]}"] = fields[1]
    for section, names in SECTIONS.items():
        for name in names:
            if f"{section} {name}" not in figures:
                raise ValueError(f"{path}: no {name} in section '{section}'")
    return figures


def read_commit(path):
    # The commit of the RTL and whether the RTL differed from it, as the
    # layout rule wrote them before the flow started.
    with open(path) as handle:
        fields = handle.read().split()
    if len(fields) != 2 or fields[1] not in ("clean", "modified"):
        raise ValueError(f"{path}: commit line not understood")
    return fields[0] if fields[1] == "clean" else f"{fields[0]}+modified"


def read_violations(path):
    # The router reports the count after each pass of detailed routing, and
    # the last one holds.
    counts = []
    with open(path) as handle:
        for line in handle:
            match = VIOLATIONS.search(line)
            if match:
                counts.append(match.group(1))
    if not counts:
        raise ValueError(f"{path}: no count of routing violations")
    return counts[-1]


def read_run_time(folder):
    # Every step of the flow ends its log with its wall-clock time and peak
    # memory. A step whose log lacks the line did not finish.
    seconds = 0.0
    peak = 0
    logs = sorted(name for name in os.listdir(folder) if name.endswith(".log"))
    if "6_report.log" not in logs:
        raise ValueError(f"{folder}: no log of the final report")
    for name in logs:
        path = os.path.join(folder, name)
        match = None
        with open(path) as handle:
            for line in handle:
                match = ELAPSED.search(line) or match
        if match is None:
            raise ValueError(f"{path}: no elapsed time")
        fields = [float(field) for field in match.group(1).split(":")]
        step_seconds = 0.0
        for field in fields:
            step_seconds = step_seconds * 60 + field
        seconds += step_seconds
        peak = max(peak, int(match.group(2)))
    return f"{seconds / 60:.1f}", f"{peak / 1024 / 1024:.1f}"


def misses(row):
    found = []
    for key in SLACKS:
        try:
            slack = float(row[key])
        except ValueError:
            raise ValueError(f"{key} is not a number: {row[key]}") from None
        if slack < 0:
            found.append(f"{key.replace(' worst_slack', '')} {row[key]} ps")
    for key in COUNTS:
        if not row[key].isdigit():
            raise ValueError(f"{key} is not a count: {row[key]}")
        if int(row[key]) > 0:
            found.append(f"{key} {row[key]}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="folder with one flow folder per target")
    parser.add_argument("--out", help="write the table here as well")
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    rows = []
    failed = False
    for target in args.targets:
        flow = os.path.join(args.work, target)
        summary = os.path.join(flow, "reports", "asap7", target, "base", "6_summary.rpt")
        route_log = os.path.join(flow, "logs", "asap7", target, "base", "5_2_route.log")
        try:
            row = read_summary(summary)
            row["rtl commit"] = read_commit(os.path.join(flow, "rtl_commit"))
            row["route violations"] = read_violations(route_log)
            row["run minutes"], row["peak memory"] = read_run_time(os.path.dirname(route_log))
            missed = misses(row)
        except (OSError, ValueError) as error:
            print(f"error: {target}: {error}", file=sys.stderr)
            failed = True
            row = {"result": "no report"}
        else:
            row["result"] = "missed" if missed else "met"
            for miss in missed:
                print(f"error: {target}: {miss}", file=sys.stderr)
            failed = failed or bool(missed)
        row["target"] = target
        row["make target"] = f"pnr-{target}"
        rows.append(row)

    widths = [max(len(title), *(len(row.get(key, "-")) for row in rows)) for key, title in COLUMNS]
    lines = ["  ".join(title.ljust(width) for (_, title), width in zip(COLUMNS, widths))]
    for row in rows:
        lines.append("  ".join(row.get(key, "-").ljust(width)
                               for (key, _), width in zip(COLUMNS, widths)))
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
