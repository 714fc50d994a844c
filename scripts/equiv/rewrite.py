#!/usr/bin/env python3
"""Prove a module of the working tree equal to its version at a git revision.

With --eqy the two versions go to eqy, and with --equiv to Yosys's equiv_make,
equiv_simple and equiv_induct. Both pair the registers of the versions by name.
With --miter the given miter module instantiates the old version, renamed with
the suffix _old, beside the new one, and sby proves its assertions with abc pdr
or, with --induction, by k-induction with smtbmc and yices.
With --all-configs the proof runs once at every parameter set at which the
design instantiates the module (scripts/equiv/configs.py), and passes only if
every one of them is proved. A proof that fails or does not finish is no
proof."""

import argparse
import os
import re
import shutil
import subprocess
import sys


def old_source(root, revision, path):
    return subprocess.run(["git", "show", f"{revision}:{path}"], cwd=root, check=True,
                          capture_output=True, text=True).stdout


def with_config(text, config):
    if not config:
        return text
    return re.sub(r"(parameter\s+hem_cfg_t\s+CFG\s*=\s*)HEM_CFG_\w+", rf"\g<1>{config}", text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--revision", required=True, help="revision of the old version")
    parser.add_argument("--top", required=True, help="module to compare")
    parser.add_argument("--file", required=True, help="source of the module")
    parser.add_argument("--packages", nargs="*", default=[], help="sources read ahead of it")
    parser.add_argument("--config", help="hem_pkg configuration to take as CFG's default")
    parser.add_argument("-G", dest="params", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--eqy", action="store_true")
    parser.add_argument("--equiv", action="store_true")
    parser.add_argument("--miter", help="miter source, top module miter")
    parser.add_argument("--induction", type=int, metavar="DEPTH",
                        help="prove the miter by k-induction to this depth instead of pdr")
    parser.add_argument("--all-configs", action="store_true",
                        help="prove at every parameter set that the design instantiates")
    parser.add_argument("--name", required=True, help="work folder name")
    parser.add_argument("--out", default="build/equiv")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    if [args.eqy, args.equiv, bool(args.miter)].count(True) != 1:
        sys.exit("error: give exactly one of --eqy, --equiv and --miter")

    root = os.path.abspath(args.root)
    if args.all_configs:
        listing = subprocess.run([sys.executable, os.path.join(root, "scripts", "equiv", "configs.py"),
                                  "--root", root, "--module", args.top],
                                 capture_output=True, text=True)
        if listing.returncode != 0:
            print(listing.stdout + listing.stderr)
            return 1
        sets = [line.split("#")[0].split() for line in listing.stdout.splitlines() if line.strip()]
    else:
        sets = [args.params]

    failed = 0
    for index, params in enumerate(sets):
        name = args.name if len(sets) == 1 else f"{args.name}_{index}"
        config = args.config
        passed = []
        for param in params:
            key, _, value = param.partition("=")
            if key == "CFG":
                config = value
            else:
                passed.append(param)
        print(f"{name}: {' '.join(params)}", flush=True)
        if not prove(args, root, name, config, passed):
            failed += 1
    print(f"{len(sets) - failed} of {len(sets)} parameter sets proved equal")
    return 0 if failed == 0 else 1


def prove(args, root, name, config, params):
    work = os.path.abspath(os.path.join(args.out, name))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    packages = [os.path.join(root, path) for path in args.packages]
    with open(os.path.join(root, args.file)) as handle:
        new_text = with_config(handle.read(), config)
    old_text = with_config(old_source(root, args.revision, args.file), config)
    with open(os.path.join(work, "new.sv"), "w") as handle:
        handle.write(new_text)
    params = " ".join(f"-G {param}" for param in params)

    if args.eqy:
        with open(os.path.join(work, "old.sv"), "w") as handle:
            handle.write(old_text)
        sections = []
        for side, source in (("gold", "old.sv"), ("gate", "new.sv")):
            sources = " ".join(packages + [source])
            sections.append(f"[{side}]\nread_slang -D SYNTHESIS {sources} --top {args.top} "
                            f"{params}\nprep -top {args.top}\nmemory_map\n")
        sections.append("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
        config = os.path.join(work, "proof.eqy")
        with open(config, "w") as handle:
            handle.write("\n".join(sections))
        command = ["eqy", "-j", "1", "-f", "proof.eqy"]
    elif args.equiv:
        with open(os.path.join(work, "old.sv"), "w") as handle:
            handle.write(old_text)
        lines = []
        for side, source in (("gold", "old.sv"), ("gate", "new.sv")):
            sources = " ".join(packages + [source])
            lines += [f"read_slang -D SYNTHESIS --unroll-limit 1000000 {sources} "
                      f"--top {args.top} {params}",
                      f"prep -top {args.top}", "async2sync", f"rename {args.top} {side}",
                      f"design -stash {side}"]
        lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
                  "equiv_make gold gate equiv", "hierarchy -top equiv", "equiv_simple",
                  "equiv_induct", "equiv_status -assert"]
        with open(os.path.join(work, "proof.ys"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        command = ["yosys", "-q", "-l", "yosys.log", "proof.ys"]
    else:
        renamed = re.sub(rf"\bmodule\s+{args.top}\b", f"module {args.top}_old", old_text)
        with open(os.path.join(work, "old.sv"), "w") as handle:
            handle.write(renamed)
        shutil.copy(os.path.join(root, args.miter), os.path.join(work, "miter.sv"))
        sources = " ".join(packages + ["old.sv", "new.sv", "miter.sv"])
        config = os.path.join(work, "proof.sby")
        depth = f"depth {args.induction}\n" if args.induction else ""
        engine = "smtbmc yices" if args.induction else "abc pdr"
        with open(config, "w") as handle:
            handle.write(f"[options]\nmode prove\n{depth}\n[engines]\n{engine}\n\n[script]\n"
                         f"read_slang -D SYNTHESIS {sources} --top miter {params}\n"
                         f"prep -top miter\n\n[files]\n" +
                         "\n".join(packages + [os.path.join(work, name)
                                               for name in ("old.sv", "new.sv", "miter.sv")])
                         + "\n")
        command = ["sby", "-f", "proof.sby"]

    try:
        result = subprocess.run(command, cwd=work, timeout=args.timeout,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except subprocess.TimeoutExpired:
        print(f"{name}: no answer within {args.timeout} s")
        return False
    with open(os.path.join(work, "proof.log"), "w") as handle:
        handle.write(result.stdout)
    proved = result.returncode == 0
    print(f"{name}: {'proved equal' if proved else 'not proved'}")
    if not proved:
        print("\n".join(result.stdout.splitlines()[-15:]))
    return proved



if __name__ == "__main__":
    sys.exit(main())
