#!/usr/bin/env python3
"""Prove one row of the mutant table equivalent to the original with eqy, on one
module at given parameters. A proof that fails or does not finish is no proof."""

import argparse
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import apply, read_table  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ident", help="mutant id, for example m19")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="scripts/mutants/mutants.tsv")
    parser.add_argument("--top", required=True, help="module to compare")
    parser.add_argument("--files", nargs="+", required=True, help="sources, packages first")
    parser.add_argument("-G", dest="params", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--depth", type=int, default=5, help="induction depth")
    parser.add_argument("--out", default="build/mutants/equiv")
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rows = {row[0]: row for row in read_table(os.path.join(root, args.table))}
    if args.ident not in rows:
        sys.exit(f"error: no row {args.ident}")
    row = rows[args.ident]
    if row[1] not in args.files:
        sys.exit(f"error: {row[1]} is not among the sources")

    work = os.path.abspath(os.path.join(args.out, args.ident))
    if os.path.exists(work):
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        for path in args.files:
            dest = os.path.join(work, side, path)
            os.makedirs(os.path.dirname(dest), exist_ok=True)
            shutil.copy(os.path.join(root, path), dest)
    problem = apply(os.path.join(work, "gate"), row)
    if problem:
        sys.exit(f"error: {args.ident}: {problem}")

    params = " ".join(f"-G {param}" for param in args.params)
    sections = []
    for side in ("gold", "gate"):
        sources = " ".join(os.path.join(side, path) for path in args.files)
        sections.append(f"[{side}]\nread_slang -D SYNTHESIS {sources} --top {args.top} {params}\n"
                        f"prep -top {args.top}\nmemory_map\n")
    sections.append(f"[strategy sby]\nuse sby\ndepth {args.depth}\nengine smtbmc yices\n")
    config = os.path.join(work, f"{args.ident}.eqy")
    with open(config, "w") as handle:
        handle.write("\n".join(sections))

    try:
        result = subprocess.run(["eqy", "-f", os.path.basename(config)], cwd=work,
                                timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"{args.ident}: no answer within {args.timeout} s")
        return 1
    print(f"{args.ident}: {'proved equivalent' if result.returncode == 0 else 'not proved'}")
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
