#!/usr/bin/env python3
"""Run a command under a limit on resident memory and on wall-clock time."""

import argparse
import os
import signal
import subprocess
import sys
import time


def group_resident_kb(group):
    total = 0
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            if os.getpgid(int(name)) != group:
                continue
            with open(f"/proc/{name}/status") as handle:
                for line in handle:
                    if line.startswith("VmRSS:"):
                        total += int(line.split()[1])
                        break
        except (OSError, ValueError):
            continue
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mem-gb", type=float, required=True)
    parser.add_argument("--time-s", type=float, required=True)
    parser.add_argument("--poll-s", type=float, default=5.0)
    parser.add_argument("--nice", type=int, default=10)
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command given")

    # The command and every process it starts share one process group, and
    # their resident memory is summed. An address-space limit is not used
    # because the router reserves about four times the memory it touches.
    # The priority is set, not added to, so that a caller under nice does not
    # leave the tools at the lowest priority.
    def set_priority():
        try:
            os.setpriority(os.PRIO_PROCESS, 0, args.nice)
        except PermissionError:
            os.nice(max(0, args.nice - os.nice(0)))

    process = subprocess.Popen(command, start_new_session=True, preexec_fn=set_priority)
    limit_kb = args.mem_gb * 1024 * 1024
    start = time.monotonic()
    peak_kb = 0
    reason = None
    while process.poll() is None:
        resident_kb = group_resident_kb(process.pid)
        peak_kb = max(peak_kb, resident_kb)
        if resident_kb > limit_kb:
            reason = f"resident memory {resident_kb / 1024 / 1024:.1f} GB passed {args.mem_gb} GB"
        elif time.monotonic() - start > args.time_s:
            reason = f"run time passed {args.time_s:.0f} s"
        if reason:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            break
        try:
            process.wait(timeout=args.poll_s)
        except subprocess.TimeoutExpired:
            pass

    print(f"limit: peak resident memory {peak_kb / 1024 / 1024:.1f} GB, "
          f"{time.monotonic() - start:.0f} s", file=sys.stderr)
    if reason:
        print(f"error: stopped, {reason}", file=sys.stderr)
        return 1
    return process.returncode


if __name__ == "__main__":
    sys.exit(main())
