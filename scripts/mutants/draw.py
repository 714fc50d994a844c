#!/usr/bin/env python3
"""Draw RTL lines with shuf and add one mutant per line to the mutant table, so that
every unit holds at least a given number of rows."""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys

HEADER = ["id", "file", "line", "old", "new", "test"]
CONTROL_NAME = re.compile(
    r"(state|valid|ready|_en\b|^en\b|enable|busy|done|grant|push|pop|full|empty|write|stall|hold|"
    r"_q\b|count|ptr|slot)", re.IGNORECASE)
ENABLE_NAME = re.compile(r"(valid|ready|_en\b|^en\b|enable|push|pop|write|grant|_we\b|_ce\b)",
                         re.IGNORECASE)
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?)([A-Za-z_][\w.\[\]:+\-' ]*?)(\s*(?:<=|=)(?!=)\s*)(.+?)(;\s*)$")
# An assignment whose right-hand side goes on past its line.
ASSIGN_OPEN = re.compile(r"^(\s*(?:assign\s+)?)([A-Za-z_][\w.\[\]:+\-' ]*?)(\s*(?:<=|=)(?!=)\s*)(.*?)(\s*)$")
IF = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|import\b|input\b|output\b|inout\b|parameter\b|"
                  r"localparam\b|typedef\b|for\s*\(|function\b|endfunction|return\b|end\b|begin\b|"
                  r"case\b|unique\b|priority\b|default\b|else\b|\)|#\(|"
                  r"(logic|wire|reg|bit|int|integer|genvar|automatic)\b|[A-Za-z_]\w*_[te]\s+[A-Za-z_]|"
                  r"[A-Z][A-Z0-9_]*\s*(=|:))")
# Reset branches, generate conditions, constant functions and the sinks of
# unused bits are not drawn.
RESET_IF = re.compile(r"^\s*if\s*\(\s*!\s*rst_\w*\s*\)")
NOT_DRAWN = re.compile(r"^\s*if\s*\(\s*!\s*rst_\w*\s*\)|\breturn\b|:\s*g_\w+|^\s*(assign\s+)?unused\w*\s*=")


# Units whose own test carries another name. A row names one run, the test
# and its seed, and the fastest run that holds the unit is preferred.
UNIT_TESTS = {
    "frame": "lane", "reset_sync": "host", "lane_ingress": "lane", "lane_result": "lane",
    "delay_line": "lane", "ram_sp": "level_stage", "ram_rows": "level_stage",
    "ram_1r1w": "vrf_counters", "level_mem": "level_stage", "secded_word_enc": "level_stage",
    "secded_word_dec": "level_stage", "secded_enc": "secded", "secded_dec": "secded",
    "ovf_match": "ovf_table", "maint_ports": "maint_seq", "top": "top_cmd_basic",
    "fifo": "host", "port_open": "host", "walk_step": "tree_engine", "walk_ctrl": "tree_engine",
}
UNIT_FOLDER_TESTS = {
    "host": "host", "update": "tree_engine",
}
UNIT_PREFIX_TESTS = {
    "alloc": "alloc", "walk_": "range_walk",
}


def unit_test(unit, folder, tests):
    """The run that a new row names: its unit's test, seed 1."""
    names = [UNIT_TESTS.get(unit), unit]
    names += [test for prefix, test in UNIT_PREFIX_TESTS.items() if unit.startswith(prefix)]
    names.append(UNIT_FOLDER_TESTS.get(folder))
    name = next((name for name in names if name in tests), None)
    return f"{name}/{tests[name]}" if name else "-"


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def region(code):
    """Span of the expression that a fault may touch: a condition or a right-hand side."""
    match = IF.match(code)
    if match:
        start = match.end() - 1
        end = matching_paren(code, start)
        return (start + 1, end) if end > 0 else None
    match = ASSIGN.match(code) or ASSIGN_OPEN.match(code)
    if match:
        return match.start(4), match.end(4)
    return 0, len(code)


def masked(text):
    """Blank out selects, indexes and cast widths so that no fault lands in a width."""
    text = re.sub(r"\(([^()]*)\)'", lambda found: "(" + " " * len(found.group(1)) + ")'", text)
    result, depth = [], 0
    for char in text:
        depth += char == "["
        result.append(char if depth == 0 else " ")
        depth -= char == "]" and depth > 0
    return "".join(result)


def substitute(code, span, pattern, replacement):
    start, end = span
    found = re.search(pattern, masked(code[start:end]))
    if not found:
        return None
    part = code[start:end]
    return code[:start] + part[:found.start()] + found.expand(replacement) + part[found.end():] + code[end:]


def off_by_one(code, span):
    start, end = span
    found = re.search(r"(\d+)'([bdh])([0-9a-fA-F_]+)\b", code[start:end])
    if not found:
        return None
    width, base, digits = int(found.group(1)), found.group(2), found.group(3).replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
    value = value + 1 if value + 1 < (1 << width) else value - 1
    text = f"{width}'{base}{format(value, {'b': 'b', 'd': 'd', 'h': 'x'}[base])}"
    begin = start + found.start()
    return code[:begin] + text + code[start + found.end():]


def swap_ternary(code, span):
    start, end = span
    part = code[start:end]
    if part.count("?") != 1 or part.count(":") != 1:
        return None
    question, colon = part.index("?"), part.index(":")
    if colon < question:
        return None
    depth, stop = 0, len(part)
    for index in range(colon + 1, len(part)):
        depth += (part[index] == "(") - (part[index] == ")")
        if depth < 0 or depth == 0 and part[index] in ",;":
            stop = index
            break
    first, second = part[question + 1:colon].strip(), part[colon + 1:stop].strip()
    if not first or not second or first.count("(") != first.count(")"):
        return None
    new = part[:question] + f"? {second} : {first}" + (" " if stop < len(part) and part[stop - 1] == " " else "")
    return code[:start] + new + part[stop:] + code[end:]


def invert_condition(code, span):
    if not IF.match(code):
        return None
    start, end = span
    return code[:start] + f"!({code[start:end]})" + code[end:]


def stuck_enable(code, span):
    match = ASSIGN.match(code)
    if not match or not ENABLE_NAME.search(match.group(2).split("[")[0].split(".")[-1]):
        return None
    if re.fullmatch(r"'0|(\d*'[bdh])?0+", match.group(4).strip()):
        return None
    return code[:match.start(4)] + "'0" + code[match.end(4):]


def faults_of(code, span, fallback=False):
    """The faults that apply to a line. The stuck-at-zero fault on a signal
    that is not an enable is offered only in the fallback draw."""
    return [(name, result) for name, operator in OPERATORS
            if (result := operator(code, span)) is not None and result != code
            and (name == "stuck at zero") == fallback]


def stuck_zero(code, span):
    match = ASSIGN.match(code)
    if not match or re.fullmatch(r"'[01]|(\d*'[bdh])?[0-9a-fA-F_]+|\{?'\{.*", match.group(4).strip()):
        return None
    return code[:match.start(4)] + "'0" + code[match.end(4):]


# The fixed list of faults, in the order in which they are offered. A stuck
# enable is a stuck-at-zero fault on a handshake or enable. The last entry is
# the same fault on any other signal. It is drawn only for a unit that has too
# few lines for the others, such as one made mostly of wiring and registers.
OPERATORS = [
    ("== to !=", lambda c, s: substitute(c, s, r"==", "!=")),
    ("!= to ==", lambda c, s: substitute(c, s, r"!=", "==")),
    ("< to <=", lambda c, s: substitute(c, s, r"(?<![<=!])<(?![<=])", "<=")),
    ("<= to <", lambda c, s: substitute(c, s, r"<=", "<")),
    ("> to >=", lambda c, s: substitute(c, s, r"(?<![->=])>(?![>=])", ">=")),
    (">= to >", lambda c, s: substitute(c, s, r">=", ">")),
    ("&& to ||", lambda c, s: substitute(c, s, r"&&", "||")),
    ("|| to &&", lambda c, s: substitute(c, s, r"\|\|", "&&")),
    ("& to |", lambda c, s: substitute(c, s, r"(?<=\s)&(?=\s)", "|")),
    ("| to &", lambda c, s: substitute(c, s, r"(?<=\s)\|(?=\s)", "&")),
    ("+ 1 to - 1", lambda c, s: substitute(c, s, r"\+\s*(1'b1|1'd1|'d1|1)\b", r"- \1")),
    ("- 1 to + 1", lambda c, s: substitute(c, s, r"-\s*(1'b1|1'd1|'d1|1)\b", r"+ \1")),
    ("swap ternary arms", swap_ternary),
    ("invert condition", invert_condition),
    ("constant off by one", off_by_one),
    ("stuck enable", stuck_enable),
    ("stuck at zero", stuck_zero),
]


def split_comment(line):
    index = line.find("//")
    return (line, "") if index < 0 else (line[:index].rstrip(), line[index:])


def candidates(path):
    """Yield (line number, text, is_control, is_fallback) for each line that some fault
    applies to. A fallback line has only the stuck-at-zero fault."""
    in_assertions = 0
    in_function = False
    in_block_comment = False
    always_depth = None
    reset_depth = 0
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, line in enumerate(lines, 1):
        code, _ = split_comment(line)
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if "/*" in code:
            in_block_comment = "*/" not in code
            continue
        stripped = code.strip()
        if re.match(r"`ifn?def\s+SYNTHESIS", stripped):
            in_assertions += 1
            continue
        if in_assertions:
            if re.match(r"`if", stripped):
                in_assertions += 1
            elif re.match(r"`endif", stripped):
                in_assertions -= 1
            continue

        # Constant functions size the design and are not drawn.
        if re.match(r"function\b", stripped):
            in_function = True
        if in_function:
            in_function = not re.match(r"endfunction\b", stripped)
            continue

        starts_always = re.search(r"\balways_(ff|comb)\b", stripped) is not None
        if starts_always:
            always_depth = 0
        inside = always_depth is not None
        if inside:
            always_depth += len(re.findall(r"\bbegin\b", stripped))
            always_depth -= len(re.findall(r"\bend\b", stripped))
            if always_depth <= 0 and not starts_always:
                always_depth = None
            elif starts_always and always_depth == 0 and stripped.endswith(";"):
                always_depth = None

        # The body of a reset branch is skipped up to the end that closes it.
        if reset_depth:
            reset_depth -= len(re.findall(r"\bend\b", stripped))
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", stripped))
                continue
            reset_depth = 0
        if not stripped or starts_always or SKIP.match(stripped) and not IF.match(stripped):
            continue
        if NOT_DRAWN.search(stripped):
            if RESET_IF.match(stripped) and re.search(r"\bbegin\b", stripped):
                reset_depth = 1
            continue
        span = region(code)
        if span is None:
            continue
        fallback = not faults_of(code, span)
        if fallback and not faults_of(code, span, fallback=True):
            continue
        control = False
        if inside:
            target = ASSIGN.match(code)
            name = target.group(2) if target else ""
            control = bool(IF.match(code) or re.search(r"==|!=|<(?!=)|>", code[span[0]:span[1]])
                           or CONTROL_NAME.search(name))
        yield number, line, control, fallback


def random_source(path, seed):
    with open(path, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuf(items, count, source):
    if count <= 0 or not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def unit_tests(test_list):
    """Test names and the first seed of each."""
    names = {}
    with open(test_list) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 4 and fields[0] != "options":
                names[fields[0]] = fields[3].split(",")[0]
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="scripts/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--per-unit", type=int, default=3, help="rows that every unit holds at least")
    parser.add_argument("--exclude", action="append", default=[],
                        help="an RTL file left out of this draw")
    parser.add_argument("--seed", default="hematite-lpm", help="text from which the random bytes are made")
    parser.add_argument("--work", default="build/mutants/draw")
    args = parser.parse_args()

    os.chdir(args.root)
    files = sorted(path for path in glob.glob("rtl/**/*.sv", recursive=True)
                   if not path.startswith("rtl/pkg/") and not path.endswith("_pkg.sv"))
    if not files:
        sys.exit("no RTL files found under rtl/")
    missing = [path for path in args.exclude if path not in files]
    if missing:
        sys.exit(f"not an RTL unit: {', '.join(missing)}")
    tests = unit_tests(args.tests)

    rows, comments = [], []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            lines = [line.rstrip("\n") for line in handle if line.strip()]
        comments = [line for line in lines if line.startswith("#")]
        rows = [line.split("\t") for line in lines if not line.startswith("#")]
        if rows[0][:len(HEADER)] != HEADER:
            sys.exit(f"{args.table}: first line is not the header")
        rows = rows[1:]
    taken = {(row[1], row[2]) for row in rows}
    taken_texts = {(row[1], row[3]) for row in rows}
    held = {path: sum(row[1] == path for row in rows) for path in files}

    # Each unit gets the rows it lacks, half control logic and half the rest,
    # the odd row going to control and to the rest in turn. Lines already in
    # the table are not drawn again, and rows already there stay as they are.
    os.makedirs(args.work, exist_ok=True)
    drawn, texts = [], {}
    odd = 0
    for path in files:
        need = args.per_unit - held[path]
        if path in args.exclude or need <= 0:
            continue
        pools = {True: [], False: [], None: []}
        for number, text, control, fallback in candidates(path):
            if (path, str(number)) not in taken and (path, text.strip()) not in taken_texts:
                pools[None if fallback else control].append(f"{path}:{number}")
                texts[f"{path}:{number}"] = text
        source = os.path.join(args.work, "random.bin")
        random_source(source, f"{args.seed}:{path}")
        control_count = need // 2 + (need % 2) * (odd % 2 == 0)
        odd += need % 2
        control_count = min(control_count, len(pools[True]))
        control_count = max(control_count, need - len(pools[False]))
        picked = shuf(pools[True], control_count, source) + \
            shuf(pools[False], need - control_count, source)
        fallbacks = shuf(pools[None], need - len(picked), source)
        if len(picked) + len(fallbacks) < need:
            print(f"note: {path} has {held[path] + len(picked) + len(fallbacks)} rows, every line "
                  f"that a fault applies to is drawn")
        drawn += [(key, False) for key in picked] + [(key, True) for key in fallbacks]

    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
    new_rows = []
    for key, fallback in drawn:
        path, number = key.rsplit(":", 1)
        text = texts[key]
        code, comment = split_comment(text)
        span = region(code)
        faults = faults_of(code, span, fallback)
        pick = int(hashlib.sha256(f"{args.seed}:{key}".encode()).hexdigest(), 16) % len(faults)
        new_code = faults[pick][1]
        new_text = new_code + (" " + comment if comment else "")
        unit = os.path.basename(path)[:-len(".sv")].removeprefix("hem_")
        folder = os.path.basename(os.path.dirname(path))
        new_rows.append([f"m{next_id:02d}", path, number, text.strip(), new_text.strip(),
                         unit_test(unit, folder, tests)])
        next_id += 1

    with open(args.table, "w") as handle:
        handle.writelines(line + "\n" for line in comments)
        handle.write("\t".join(HEADER) + "\n")
        for row in rows + new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {args.table}")


if __name__ == "__main__":
    main()
