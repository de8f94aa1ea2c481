#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf and add them to mutants.tsv.

Usage: dv/mutants/draw.py [CONTROL DATAPATH] [--files FILE[:FIRST-LAST] ...]
                         [--since REV] [--variant s]
(15 of each by default)

A line is control when it holds an if, else if or case condition, or when it
assigns a signal that is reset under i_rst_n in its file (a _nxt signal counts
as its _r register) or that is declared one bit wide. Every other line is
datapath. Existing rows are kept and lines already in the table are skipped,
so a later draw only adds rows. A condition that names no signal (a generate
choice), an assignment to an upper-case constant and a cast width are never
drawn. A file belongs to the test unit whose test.mk lists it, the unit named
by its prefix when several do.

--files draws only from the files named, or from the lines FIRST to LAST of a
file (a file may be named more than once). --since keeps only the lines that
git blame gives to commits after REV. The candidates are shuffled with the
same seed as a full draw. --variant s gives each row the unit's default S case.
"""
import argparse
import glob
import os
import re
import subprocess
import sys

SEED = "methone-das-mutants"
TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "class", "old", "new", "unit", "test", "waiver"]
HEADER = (
    "# deliberate test bugs: each row is applied by dv/mutants/run.sh to a copy\n"
    "# of the tree under the build folder, never to rtl/\n"
    "# waiver: the reason a survivor is accepted, for at most two rows\n"
)
SKIPPED_FILES = re.compile(r"mth_\w*pkg\.sv$|mth_ram_\w+\.sv$|mth_fifo\.sv$|mth_top\.sv$")

# default case per test unit, before review of the row
DEFAULT_CASE = {
    "ddc": "ddc_random",
    "derot": "derot_d_random",
    "dma": "dma_random",
    "golay": "golay_d_codes",
    "laser": "laser_random",
    "pair": "pair_random",
    "phase": "phase_random",
    "refpath": "refpath_acquire_64",
    "regs": "regs_access",
    "timebase": "timebase_grid",
    "unwrap": "unwrap_random",
}
DEFAULT_CASE_S = {
    "pair": "pair_s_random",
    "phase": "phase_s_random",
    "regs": "regs_s_access",
    "unwrap": "unwrap_s_random",
}

TOKEN = re.compile(
    r"\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+|'[01xXzZ]|[A-Za-z_][\w$]*|\d+"
    r"|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|::|->|\S"
)
ASSIGN = re.compile(
    r"^\s*([\w']+\s*:\s*)?(assign\s+)?(?P<target>[A-Za-z_]\w*)(\s*\[[^\]]*\]|\.\w+)*\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|unique\s+case|case)\s*\(")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
    r"typedef|genvar|module|import|function|endfunction|for)\b|^\s*[a-z]\w*_t\s"
)
ONE_BIT = re.compile(r"^\s*(input|output)?\s*(logic|wire|reg|bit)\s+([A-Za-z_]\w*)\s*(\[[^\]]*\]\s*)*[;,]")
RESET = re.compile(r"^\s*(end\s+else\s+)?if\s*\(\s*!i_rst_n\s*\)")
BINARY_LEFT = re.compile(r"[\w$)\]']")


def shuffle(items):
    source = f"openssl enc -aes-256-ctr -pass pass:{SEED} -nosalt </dev/zero 2>/dev/null"
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<({source})"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def test_units():
    units = {}
    for makefile in sorted(glob.glob("dv/unit/*/test.mk")):
        unit = os.path.basename(os.path.dirname(makefile))
        for path in re.findall(r"rtl/mth_\w+\.sv", open(makefile).read()):
            if path not in units or path.startswith(f"rtl/mth_{unit}"):
                units[path] = unit
    return units


def code_of(line):
    return line.split("//")[0].rstrip()


def scan(lines):
    """Return the reset and one-bit signal names and the drawable lines with their class."""
    reset, one_bit, drawable = set(), set(), {}
    reset_indent, in_check, pending = None, False, None
    for number, line in enumerate(lines, 1):
        code = code_of(line)
        indent = len(line) - len(line.lstrip())
        if code.strip().startswith("`ifndef SYNTHESIS"):
            in_check = True
        if in_check:
            in_check = not code.strip().startswith("`endif")
            continue
        if not code.strip():
            continue
        match = ONE_BIT.match(code)
        if match:
            one_bit.add(match.group(3))
        if reset_indent is not None and indent <= reset_indent:
            reset_indent = None
        if reset_indent is not None and ASSIGN.match(code):
            reset.add(ASSIGN.match(code).group("target"))
        if RESET.match(code):
            reset_indent = indent

        if pending is not None and (code.strip() in ("begin", "end") or DECLARATION.match(code)):
            pending = None
            continue
        if pending is not None:
            drawable[number] = pending
        elif CONDITION.match(code):
            names = re.sub(r"\bbegin$", "", code[CONDITION.match(code).end():])
            if not re.search(r"\b[a-z]", names):
                continue
            drawable[number] = ("condition", None)
        elif ASSIGN.match(code) and not DECLARATION.match(code):
            target = ASSIGN.match(code).group("target")
            if re.fullmatch(r"[A-Z][A-Z0-9_]*", target):
                continue
            drawable[number] = ("assign", target)
        else:
            continue
        ends = code.endswith(";") or code.endswith("begin") or code.endswith("end")
        pending = None if ends else drawable[number]
    return reset, one_bit, drawable


def classify(kind, target, reset, one_bit):
    if kind == "condition":
        return "control"
    register = re.sub(r"_nxt$", "_r", target)
    if target in reset or register in reset or target in one_bit:
        return "control"
    return "datapath"


def expression_start(code, kind):
    if kind == "assign":
        match = ASSIGN.match(code)
        if match:
            return match.end()
    match = CONDITION.match(code)
    return match.end() - 1 if match else 0


def mutate(code, kind):
    """Apply the first operator of the fixed list that fits, at its first place."""
    start = expression_start(code, kind)
    tokens = [(m.group(), m.start(), m.end()) for m in TOKEN.finditer(code, start)]

    # a cast width such as (IN_W + 1)'(x) is not a fault site
    opened, cast = [], set()
    for index, (text, _, end) in enumerate(tokens):
        if text == "(":
            opened.append(index)
        elif text == ")" and opened:
            begin = opened.pop()
            if code[end:].startswith("'"):
                cast.update(range(begin, index + 1))
    tokens = [token if index not in cast else ("", 0, 0) for index, token in enumerate(tokens)]

    def binary(index):
        return index > 0 and BINARY_LEFT.match(tokens[index - 1][0][-1:]) is not None

    def replace(index, text):
        _, begin, end = tokens[index]
        return code[:begin] + text + code[end:]

    swaps = [("==", "!="), ("!=", "=="), ("<", "<="), ("<=", "<"), (">", ">="),
             (">=", ">"), ("&&", "||"), ("||", "&&"), ("+", "-"), ("-", "+")]
    for old, new in swaps:
        for index, (text, _, _) in enumerate(tokens):
            if text == old and binary(index):
                return replace(index, new)
    for index, (text, _, _) in enumerate(tokens):
        if text in ("1'b0", "1'b1"):
            return replace(index, "1'b1" if text == "1'b0" else "1'b0")
    for index, (text, _, _) in enumerate(tokens):
        if text == "!":
            return replace(index, "")
    branch = CONDITION.match(code)
    if branch and branch.group(3) == "if" and code.endswith(") begin"):
        inner = code[branch.end():-len(") begin")]
        return code[:branch.end()] + "!(" + inner + ")" + code[-len(") begin"):]
    for index, (text, _, _) in enumerate(tokens):
        sized = re.fullmatch(r"(\d+)'([dD])(\d+)", text)
        if sized:
            width, base, value = int(sized.group(1)), sized.group(2), int(sized.group(3))
            value = value + 1 if value + 1 < (1 << width) else value - 1
            return replace(index, f"{width}'{base}{value}")
        if re.fullmatch(r"\d+", text) and not code[tokens[index][2]:].startswith("'"):
            return replace(index, str(int(text) + 1))
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    for line in open(TABLE):
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def selection(files):
    """Map each named file to its line ranges, None for the whole file."""
    chosen = {}
    for item in files:
        match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", item)
        if not match or not os.path.exists(match.group(1)):
            sys.exit(f"no file {item}")
        path, first, last = match.groups()
        if first is None:
            chosen[path] = None
        elif chosen.get(path, []) is not None:
            chosen.setdefault(path, []).append((int(first), int(last or first)))
    return chosen


def changed_lines(path, since):
    """Numbers of the lines of PATH that commits after SINCE last changed."""
    if subprocess.run(["git", "diff", "--quiet", "HEAD", "--", path]).returncode != 0:
        sys.exit(f"{path} differs from HEAD, commit it before a draw with --since")
    blame = subprocess.run(["git", "blame", "-s", f"{since}..HEAD", "--", path],
                           capture_output=True, text=True, check=True).stdout
    return {number for number, line in enumerate(blame.splitlines(), 1) if not line.startswith("^")}


def main():
    parser = argparse.ArgumentParser(description="draw one-line RTL mutants")
    parser.add_argument("counts", nargs="*", type=int, metavar="CONTROL DATAPATH")
    parser.add_argument("--files", nargs="+", default=[], metavar="FILE[:FIRST-LAST]")
    parser.add_argument("--since", metavar="REV")
    parser.add_argument("--variant", choices=["d", "s"], default="d")
    arguments = parser.parse_args()
    chosen = selection(arguments.files)
    cases = DEFAULT_CASE_S if arguments.variant == "s" else DEFAULT_CASE

    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    units = test_units()

    candidates, facts = [], {}
    for path in sorted(glob.glob("rtl/mth_*.sv")):
        if SKIPPED_FILES.search(path) or path not in units:
            continue
        if chosen and path not in chosen:
            continue
        lines = open(path).read().splitlines()
        reset, one_bit, drawable = scan(lines)
        facts[path] = (lines, reset, one_bit, drawable)
        ranges = chosen.get(path)
        changed = changed_lines(path, arguments.since) if arguments.since else None
        candidates += [f"{path}:{number}" for number in drawable
                       if (not ranges or any(first <= number <= last for first, last in ranges))
                       and (changed is None or number in changed)]
    missing = [path for path in chosen if path not in facts]
    if missing:
        sys.exit(f"not drawable: {' '.join(missing)}")

    counts = arguments.counts[:2] or [15, 15]
    wanted = {"control": counts[0], "datapath": counts[-1]}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    added = []
    for item in shuffle(candidates):
        path, number = item.split(":")
        lines, reset, one_bit, drawable = facts[path]
        kind, target = drawable[int(number)]
        line_class = classify(kind, target, reset, one_bit)
        old = code_of(lines[int(number) - 1]).strip()
        if wanted[line_class] == 0 or (path, old) in taken:
            continue
        new = mutate(old, kind)
        if new is None:
            continue
        wanted[line_class] -= 1
        taken.add((path, old))
        unit = units[path]
        added.append({"id": f"m{next_id:02d}", "file": path, "line": number, "class": line_class,
                      "old": old, "new": new, "unit": unit, "test": cases[unit], "waiver": ""})
        next_id += 1
        if not any(wanted.values()):
            break

    with open(TABLE, "a") as table:
        if not rows and table.tell() == 0:
            table.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(added)} rows added to {TABLE}, {sum(wanted.values())} short")


if __name__ == "__main__":
    main()
