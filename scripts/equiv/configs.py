#!/usr/bin/env python3
"""List the parameter sets at which the design instantiates a module.

slang elaborates each top (the full and reduced builds and every proof harness
of formal/) with a probe bound into the module, and the probe reports the
module's parameters at elaboration. Prints one line per set, as NAME=VALUE
words, for scripts/equiv/rewrite.py to take with -G."""

import argparse
import glob
import os
import re
import subprocess
import sys
import tempfile

# Parameters reported per module. A value is a parameter of the module or an
# expression over them.
PROBES = {
    "hem_ram_rows": ["WIDTH", "ADDR_W", "MACRO_A", "ROWS", "PAD_W"],
    "hem_secded_dec": ["DATA_W"],
    "hem_ovf_match": ["CFG"],
    "hem_level_stage": ["CFG", "STAGE"],
    "hem_level_mem": ["CFG", "FAMILY", "STAGE"],
}

# A configuration struct is reported by name, matched on the fields that tell
# the shipped ones apart.
CONFIGS = ("HEM_CFG_FULL", "HEM_CFG_REDUCED", "HEM_CFG_PROOF")


def probe_source(module):
    names = PROBES[module]
    ports = ", ".join(f"parameter {'hem_pkg::hem_cfg_t' if name == 'CFG' else 'int unsigned'} "
                      f"{name} = {'hem_pkg::HEM_CFG_FULL' if name == 'CFG' else '0'}"
                      for name in names)
    words = []
    args = []
    for name in names:
        if name == "CFG":
            cases = " : ".join(f"(CFG == hem_pkg::{config}) ? {index}" for index, config in
                               enumerate(CONFIGS))
            words.append("CFG=%0d")
            args.append(f"({cases} : {len(CONFIGS)})")
        else:
            words.append(f"{name}=%0d")
            args.append(name)
    binding = ", ".join(f".{name}({name})" for name in names)
    return (f"module probe_{module} #({ports}) ();\n"
            f"  $info(\"PROBE {module} {' '.join(words)}\", {', '.join(args)});\n"
            f"endmodule\n"
            f"bind {module} probe_{module} #({binding}) u_probe_{module} ();\n")


def sby_tops(root):
    """Top and sources of every proof harness, from its [script] and [files]."""
    tops = []
    for path in sorted(glob.glob(os.path.join(root, "formal", "*.sby"))):
        text = open(path).read()
        files = re.search(r"^\[files\]\n(.*?)(?:^\[|\Z)", text, re.S | re.M)
        script = re.search(r"^read_slang\s+(.*?)$", text, re.M)
        if not files or not script:
            continue
        paths = {os.path.basename(line.split()[-1]): line.split()[-1]
                 for line in files.group(1).splitlines() if line.strip()}
        words = script.group(1).split()
        top = words[words.index("--top") + 1]
        sources = [paths[word] for word in words if word in paths]
        defines = []
        for index, word in enumerate(words):
            if word == "-D":
                defines += ["-D", words[index + 1]]
            elif word.startswith("-D"):
                defines.append(word)
        tops.append((os.path.basename(path), top, sources, defines))
    return tops


def read_sources(root, sources):
    """Texts of the source files among the arguments, file lists followed."""
    texts = []
    words = list(sources)
    while words:
        word = words.pop(0)
        if word == "-f":
            with open(os.path.join(root, words.pop(0))) as handle:
                words = [line.split("//")[0].strip() for line in handle
                         if line.split("//")[0].strip()] + words
        elif word.endswith((".sv", ".v")):
            with open(os.path.join(root, word)) as handle:
                texts.append(handle.read())
    return texts


def elaborate(root, top, sources, options, probe):
    command = ["slang", "-q", "--top", top, "--error-limit", "0"] + options + sources + [probe]
    result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    text = result.stdout + result.stderr
    if result.returncode != 0:
        sys.exit(f"error: slang failed on {top}:\n" + "\n".join(text.splitlines()[-10:]))
    return set(re.findall(r"PROBE (\S+) ([^\"\n]*)$", text, re.M))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--module", required=True, choices=sorted(PROBES))
    args = parser.parse_args()
    root = os.path.abspath(args.root)

    models = sorted(glob.glob(os.path.join(root, "dv", "models", "*.sv")))
    runs = [("full", "hem_top", ["-f", "rtl/hem.f"] + models, []),
            ("reduced", "hem_top", ["-f", "rtl/hem.f"] + models,
             ["-G", "CFG=hem_pkg::HEM_CFG_REDUCED"])]
    runs += [(name, top, sources, defines) for name, top, sources, defines in sby_tops(root)]

    found = {}
    with tempfile.TemporaryDirectory() as work:
        probe = os.path.join(work, "probe.sv")
        with open(probe, "w") as handle:
            handle.write(probe_source(args.module))
        for name, top, sources, options in runs:
            declared = rf"^\s*module\s+{args.module}\b"
            if not any(re.search(declared, text, re.M) for text in read_sources(root, sources)):
                continue
            for module, params in elaborate(root, top, sources, options, probe):
                if module == args.module:
                    found.setdefault(params, []).append(name)

    if not found:
        sys.exit(f"error: no instance of {args.module} found")
    for params, where in sorted(found.items()):
        words = []
        for word in params.split():
            name, value = word.split("=")
            if name == "CFG":
                if int(value) >= len(CONFIGS):
                    sys.exit(f"error: {args.module} has a configuration that is not shipped")
                value = f"hem_pkg::{CONFIGS[int(value)]}"
            words.append(f"{name}={value}")
        print(" ".join(words) + "  # " + ", ".join(sorted(set(where))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
