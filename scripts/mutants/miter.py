#!/usr/bin/env python3
"""Prove one row of the mutant table equivalent to the original at a chosen
scope: a module of the design, or a wrapper that joins the mutated module to
the neighbours that drive or read it. Both versions are flattened, start from
the same state (every register zero, then any inputs, reset included) and
go into a miter whose outputs must agree in every cycle. Undefined values
are 0 in both versions, so the proof holds for that choice of synthesis
only. With --undef anyseq each takes any value in any cycle, in each version
apart, which fails wherever an undefined value of the design reaches an
output. A module named by --blackbox is cut out
of both versions: its outputs become inputs that both share, and its inputs
outputs that must agree. sby proves the miter with abc pdr, or by
k-induction with --induction. A proof that fails or does not finish is no
proof."""

import argparse
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import apply, read_table  # noqa: E402


def side_script(folder, files, top, params, defines, boxes, undef):
    sources = " ".join(os.path.join(folder, path) for path in files)
    boxed = "".join(f" --blackboxed-module {box}" for box in boxes)
    # A black box is cut out: its outputs become inputs that both versions
    # share, and its inputs outputs that must agree.
    cut = [f"expose -evert {' '.join(f't:{box}' for box in boxes)}"] if boxes else []
    return [f"read_slang {defines} {sources} --top {top} {params}{boxed}",
            f"hierarchy -top {top}", "proc", "flatten", f"hierarchy -top {top}"] + cut + [
            "opt_clean", "memory -nomap", "memory_map", "opt -fast",
            f"setundef -undriven -{undef}", f"setundef -{undef}",
            "setundef -init -zero", f"rename {top} {os.path.basename(folder)}",
            f"design -stash {os.path.basename(folder)}"]


def fix_type_parameters(folder, files, boxes):
    """The front end can't keep a module with a type parameter as a black box.
    A boxed module takes the default of each such parameter in
    its place, and the instances stop setting it. Every instance of the tree
    engine sets it to that default."""
    names = []
    for path in files:
        full = os.path.join(folder, path)
        with open(full) as handle:
            text = handle.read()
        for box in boxes:
            header = re.search(rf"\bmodule\s+{box}\b.*?\)\s*;", text, re.S)
            if not header:
                continue
            found = re.findall(r"\bparameter\s+type\s+(\w+)\s*=\s*(\w+)", header.group(0))
            for name, default in found:
                names.append(name)
                text = re.sub(rf"\bparameter\s+type\s+{name}\s*=\s*\w+",
                              f"parameter int unsigned {name}_UNUSED = 0", text)
                text = re.sub(rf"(?<!\.)\b{name}\b", default, text)
        with open(full, "w") as handle:
            handle.write(text)
    for path in files:
        full = os.path.join(folder, path)
        with open(full) as handle:
            text = handle.read()
        for name in names:
            text = re.sub(rf",\s*\.{name}\s*\(\s*\w+\s*\)", "", text)
            text = re.sub(rf"\.{name}\s*\(\s*\w+\s*\)\s*,?", "", text)
        with open(full, "w") as handle:
            handle.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ident", help="mutant id, for example m182")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="scripts/mutants/mutants.tsv")
    parser.add_argument("--top", required=True, help="module or wrapper at the scope of the proof")
    parser.add_argument("--files", nargs="+", required=True, help="sources, packages first")
    parser.add_argument("-G", dest="params", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("-D", dest="defines", action="append", default=["SYNTHESIS"])
    parser.add_argument("--blackbox", action="append", default=[],
                        help="module kept as a black box, the same in both versions")
    parser.add_argument("--undef", choices=("zero", "anyseq"), default="zero",
                        help="undefined values: 0 in both versions, or free in each")
    parser.add_argument("--induction", type=int, metavar="DEPTH",
                        help="k-induction with smtbmc and yices to this depth instead of pdr")
    parser.add_argument("--out", default="build/mutants/miter")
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
            dest = os.path.join(work, "src", side, path)
            os.makedirs(os.path.dirname(dest), exist_ok=True)
            shutil.copy(os.path.join(root, path), dest)
    for side in ("gold", "gate"):
        fix_type_parameters(os.path.join(work, "src", side), args.files, args.blackbox)
    problem = apply(os.path.join(work, "src", "gate"), row)
    if problem:
        sys.exit(f"error: {args.ident}: {problem}")

    params = " ".join(f"-G {param}" for param in args.params)
    defines = " ".join(f"-D {define}" for define in args.defines)
    lines = []
    for side in ("gold", "gate"):
        lines += side_script(os.path.join(work, "src", side), args.files, args.top, params,
                             defines, args.blackbox, args.undef)
    lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter"]
    if args.induction:
        options = f"mode prove\ndepth {args.induction}\n"
        engine = "smtbmc yices"
    else:
        options = "mode prove\n"
        engine = "abc pdr"
    config = os.path.join(work, f"{args.ident}.sby")
    with open(config, "w") as handle:
        handle.write(f"[options]\n{options}\n[engines]\n{engine}\n\n[script]\n"
                     + "\n".join(lines) + "\n")

    command = ["sby", "-f", os.path.basename(config)]
    print(f"{args.ident}: {' '.join(command)} in {work}", flush=True)
    try:
        result = subprocess.run(command, cwd=work, timeout=args.timeout,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except subprocess.TimeoutExpired:
        print(f"{args.ident}: no answer within {args.timeout} s")
        return 1
    with open(os.path.join(work, "proof.log"), "w") as handle:
        handle.write(result.stdout)
    proved = result.returncode == 0 and "DONE (PASS" in result.stdout
    if not proved:
        print("\n".join(result.stdout.splitlines()[-12:]))
    print(f"{args.ident}: {'proved equivalent' if proved else 'not proved'}")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
