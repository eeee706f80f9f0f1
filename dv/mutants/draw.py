#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults into the mutant table
# ============================================================================
"""Draw one-line RTL faults and append them to the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "status", "reason"]
WRAPPERS = {"lnt_ram_sp", "lnt_ram_1r1w", "lnt_clk_gate", "lnt_rst_sync", "lnt_fifo"}

HEADER = """\
# ============================================================================
# mutants.tsv : mutation table
# ============================================================================
#
# Every row is a deliberate test bug. dv/mutants/run.py applies it to a copy of
# the tree under build/mutants and runs the catching test there. No row is ever
# applied to the product RTL, and nothing in the RTL can switch a mutant on.
#
# Rows are added by dv/mutants/draw.py and never changed by a later draw. A row
# is removed only when it does not build or its line is gone. A survivor gets a
# new catching test, the test eqy when eqy proves the mutated module equal to
# the RTL, or status waived with a reason (two rows at most).
"""

# ----------------------------------------------------------------------------
# Line scanner
# ----------------------------------------------------------------------------

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<based>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+)
  | (?P<fill>'[01xXzZ])
  | (?P<number>\d[\d_]*)
  | (?P<name>[$`]?[A-Za-z_][\w$]*(?:::[A-Za-z_]\w*)*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|\+\+|--|->|\*\*|~&|~\||~\^|\^~|.)
""", re.VERBOSE)

DECLARATION = re.compile(
    r"(logic|wire|reg|bit|byte|int|integer|shortint|longint|real|genvar|localparam|parameter"
    r"|typedef|input|output|inout|import|export|module|endmodule|package|endpackage|function"
    r"|endfunction|task|endtask|for|foreach|always_ff|always_comb|always_latch|always|initial"
    r"|final|struct|enum|union|interface|modport)\b")
TYPED = re.compile(r"(\w+::)?\w+_[te]\b(\s*\[[^\]]*\])*\s+\w+")
INSTANCE = re.compile(r"lnt_\w+\s*(#|\w+\s*\()")
LVALUE = re.compile(r"(assign\s+)?(\{[^}]*\}|[A-Za-z_]\w*(\s*\[[^\]]*\]|\.\w+)*)\s*(<=|=)(?!=)")
CONDITION = re.compile(r"(end\s+)?(else\s+)?(if|(unique\s+|priority\s+)?case[zx]?)\s*\(")
RESET_TEST = re.compile(r"if\s*\(\s*!\s*rst_\w*ni\s*\)")

CONTROL_WORDS = set("""
    valid ready vld rdy state fsm count cnt ptr pointer addr address index idx flag busy done
    full empty enable en req request ack grant last first start stop kill flush abort error
    err stall push pop wr rd we re sel select mode phase step tag credit pending hold irq hit
    miss wrap head tail level fill age slot occ tick timer timeout wait go run active idle
    halt reload resume pulse strobe write read psel penable pwrite pready next issue commit
    outstanding drain room fresh accept ok fail reason onehot free used beat burst row col
""".split())
ENUM_NAME = re.compile(r"[A-Z][A-Z0-9]*_[A-Z0-9_]+$")
COUNTER = re.compile(r"\s*(assign\s+)?(\w+)\S*\s*<?=\s*\2\b[^+-]*[+-]")

# Faults in order of preference, after them a constant +1 and a shift amount +1
FAULTS = [
    (("==",), "!="),
    (("!=",), "=="),
    (("&&",), "||"),
    (("||",), "&&"),
    (("<",), "<="),
    (("<=",), "<"),
    ((">",), ">="),
    ((">=",), ">"),
    (("+",), "-"),
    (("-",), "+"),
    (("~", "!"), ""),
    (("1'b1",), "1'b0"),
    (("1'b0",), "1'b1"),
]
CONTROL_FAULTS = ("==", "!=", "&&", "||", "~", "1'b1", "1'b0")


def tokenize(text):
    return [(m.lastgroup, m.group(), m.start()) for m in TOKEN.finditer(text)]


def strip_comments(lines):
    """Yield (number, code) with comments removed, tracking block comments."""
    in_block = False
    for number, raw in enumerate(lines, 1):
        code, rest = "", raw
        while rest:
            if in_block:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    in_block, rest = False, rest[end + 2:]
                continue
            match = re.search(r'"(?:\\.|[^"\\])*"|//|/\*', rest)
            if not match:
                code, rest = code + rest, ""
            elif match.group() == "//":
                code, rest = code + rest[:match.start()], ""
            elif match.group() == "/*":
                code, rest, in_block = code + rest[:match.start()], rest[match.end():], True
            else:
                code, rest = code + rest[:match.end()], rest[match.end():]
        yield number, code.rstrip()


def mutable_span(code):
    """Return where the expression part of a statement line starts, and its kind."""
    stripped = code.lstrip()
    offset = len(code) - len(stripped)
    match = CONDITION.match(stripped)
    if match:
        return offset + match.end() - 1, "condition"
    match = LVALUE.match(stripped)
    if match:
        return offset + match.end(), "assignment"
    label = re.match(r"[\w:']+(\s*,\s*[\w:']+)*\s*:(?!:)", stripped)
    if label:
        return offset + label.end(), "assignment"
    return offset, "continuation"


def frozen_positions(tokens):
    """Token indexes inside part-select brackets or cast widths."""
    frozen, stack = set(), []
    for index, (kind, text, _) in enumerate(tokens):
        if text in ("[", "("):
            stack.append((text, index, False))
        elif text == ":" and stack and stack[-1][0] == "[":
            stack[-1] = (stack[-1][0], stack[-1][1], True)
        elif text in ("+:", "-:") and stack and stack[-1][0] == "[":
            stack[-1] = (stack[-1][0], stack[-1][1], True)
        elif text in ("]", ")") and stack:
            opener, start, ranged = stack.pop()
            after = next((t for t in tokens[index + 1:] if t[0] != "space"), None)
            width = opener == "(" and after is not None and after[1] in ("'", "{")
            if ranged or width:
                frozen.update(range(start, index + 1))
        if kind == "number":
            after = next((t for t in tokens[index + 1:] if t[0] != "space"), None)
            if after is not None and after[1] in ("'", "{"):
                frozen.add(index)
    return frozen


def find_fault(code, start):
    """Return (column, old, new, operator) for the preferred fault in code[start:]."""
    tokens = [t for t in tokenize(code) if t[2] >= start]
    frozen = frozen_positions(tokens)
    solid = [(i, t) for i, t in enumerate(tokens) if t[0] != "space"]

    def previous(position):
        earlier = [t for i, t in solid if i < position]
        return earlier[-1] if earlier else None

    def binary(position):
        before = previous(position)
        return before is not None and (before[0] in ("name", "number", "based", "fill")
                                       or before[1] in (")", "]", "}"))

    def replace(token, new):
        return token[2], token[1], new

    for olds, new in FAULTS:
        for index, token in solid:
            if token[0] not in ("op", "based") or token[1] not in olds:
                continue
            if olds[0] in ("+", "-") and (index in frozen or not binary(index)):
                continue
            return replace(token, new) + (olds[0],)
    for index, token in solid:
        if token[0] == "number" and index not in frozen:
            return replace(token, str(int(token[1].replace("_", "")) + 1)) + ("const+1",)
    for position, (index, token) in enumerate(solid[:-1]):
        if token[1] in ("<<", ">>", "<<<", ">>>"):
            amount = solid[position + 1][1]
            if amount[0] == "number":
                return replace(amount, str(int(amount[1].replace("_", "")) + 1)) + ("shift+1",)
            if amount[0] == "name":
                return replace(amount, f"({amount[1]} + 1)") + ("shift+1",)
    return None


def classify(code, kind, operator):
    if kind == "condition" or operator in CONTROL_FAULTS or COUNTER.match(code):
        return "control"
    for _, text, _ in (t for t in tokenize(code) if t[0] == "name"):
        if ENUM_NAME.match(text):
            return "control"
        words = re.split(r"[_.]", text.lower())
        if any(word in CONTROL_WORDS for word in words):
            return "control"
    return "datapath"


def candidates(path):
    """Yield (line, class, old, new) for every line that can take a fault."""
    lines = path.read_text().splitlines()
    depth, header, macro, braces, reset = 0, False, False, 0, 0
    for number, code in strip_comments(lines):
        stripped = code.strip()
        blocks = re.findall(r"\b(begin|end)\b", stripped)
        if reset:
            leading = len(re.match(r"(end\b\s*)*", stripped).group().split())
            reset -= leading
            if reset > 0:
                reset += blocks[leading:].count("begin") - blocks[leading:].count("end")
                continue
            reset = 0
        if RESET_TEST.match(stripped):
            reset = blocks.count("begin") - blocks.count("end")
            continue
        balance = stripped.count("(") - stripped.count(")")
        if header or macro:
            depth += balance
            if depth <= 0 and (macro or stripped.endswith(";")):
                header = macro = False
            continue
        if re.match(r"module\b", stripped):
            depth = balance
            header = not (depth <= 0 and stripped.endswith(";"))
            continue
        if stripped.startswith("`"):
            depth, macro = balance, balance > 0
            continue
        if braces or re.match(r"typedef\b", stripped):
            braces += stripped.count("{") - stripped.count("}")
            continue
        if (not stripped or DECLARATION.match(stripped) or TYPED.match(stripped)
                or INSTANCE.match(stripped) or stripped[0] in ".)"):
            continue
        # A comment before the fault would shift the columns
        raw = lines[number - 1]
        start, kind = mutable_span(code)
        fault = find_fault(code, start)
        if fault is None or not raw.startswith(code):
            continue
        column, old, new, operator = fault
        mutated = raw[:column] + new + raw[column + len(old):]
        yield number, classify(code, kind, operator), raw.strip(), mutated.strip()


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------

def read_rows(path, columns):
    rows = []
    if path.exists():
        for raw in path.read_text().splitlines():
            if raw.strip() and not raw.startswith("#"):
                fields = raw.split("\t")
                if fields[0] != columns[0]:
                    rows.append(dict(zip(columns, fields + [""] * len(columns))))
    return rows


def read_units(path):
    units = read_rows(path, ["unit", "ci", "files", "tests"])
    for unit in units:
        unit["files"] = unit["files"].split(",")
        unit["tests"] = unit["tests"].split(",")
    return units


def eligible(path):
    if not path.name.startswith("lnt_") or path.stem.endswith("_pkg") or path.stem in WRAPPERS:
        return False
    return not re.search(r"\bgenerated\b", "\n".join(path.read_text().splitlines()[:10]), re.I)


def changed_lines(name, base):
    """Line numbers of the working copy of name that differ from commit base."""
    diff = subprocess.run(["git", "diff", "--unified=0", base, "--", name], cwd=ROOT,
                          check=True, capture_output=True, text=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def shuffle(items, seed, label):
    """Shuffle with GNU shuf fed a byte stream derived from the seed."""
    if len(items) < 2:
        return list(items)
    stream = hashlib.shake_256(f"lunette-mutants:{seed}:{label}".encode())
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream.digest(64 * len(items) + 4096))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], check=True,
                                input="\n".join(items) + "\n", capture_output=True, text=True)
    return result.stdout.splitlines()


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True, help="rows to add, half of them control")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--units", type=Path, default=HERE / "units.tsv")
    parser.add_argument("--unit", action="append", help="draw only from these units")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--changed", metavar="REV",
                        help="draw only from lines added or changed since commit REV")
    options = parser.parse_args()

    units = read_units(options.units)
    if options.unit:
        units = [u for u in units if u["unit"] in options.unit]
    owned = {f for u in units for f in u["files"]}
    for path in sorted((ROOT / "rtl").glob("lnt_*.sv")):
        name = str(path.relative_to(ROOT))
        if eligible(path) and name not in owned and not options.unit:
            print(f"draw: {name} belongs to no unit in {options.units.name}")
            return 1

    rows = read_rows(options.table, COLUMNS)
    taken = {(r["file"], r["line"]) for r in rows} | {(r["file"], r["old"]) for r in rows}
    pools = {}
    for unit in units:
        for name in unit["files"]:
            changed = changed_lines(name, options.changed) if options.changed else None
            for number, kind, old, new in candidates(ROOT / name):
                if changed is not None and number not in changed:
                    continue
                if options.list:
                    print(f"{unit['unit']:8} {kind:8} {name}:{number}\n    {old}\n    {new}")
                if (name, str(number)) not in taken and (name, old) not in taken:
                    key = f"{name}:{number}"
                    pools.setdefault((unit["unit"], kind), {})[key] = (old, new)
    if options.list:
        return 0

    # Round-robin over a shuffled unit order, control first, then datapath
    # continuing from the unit where control stopped
    order = shuffle([u["unit"] for u in units], options.seed, "units")
    queues = {k: shuffle(sorted(v), options.seed, f"{k[0]}:{k[1]}") for k, v in pools.items()}
    tests = {u["unit"]: u["tests"][0] for u in units}
    control = (options.count + 1) // 2
    picks, position = [], 0
    for kind, wanted in (("control", control), ("datapath", options.count - control)):
        while wanted and any(queues.get((u, kind)) for u in order):
            unit = order[position % len(order)]
            position += 1
            if queues.get((unit, kind)):
                picks.append((unit, kind, queues[(unit, kind)].pop(0)))
                wanted -= 1
        if wanted:
            print(f"draw: {wanted} {kind} rows short, candidates exhausted")

    numbers = [int(r["id"].lstrip("m")) for r in rows if r["id"].lstrip("m").isdigit()]
    next_id = max(numbers, default=0) + 1
    if not options.table.exists():
        options.table.parent.mkdir(parents=True, exist_ok=True)
        options.table.write_text(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
    with options.table.open("a") as table:
        for unit, kind, key in picks:
            name, number = key.rsplit(":", 1)
            old, new = pools[(unit, kind)][key]
            row = [f"m{next_id:03d}", unit, kind, name, number, old, new, tests[unit], "", ""]
            table.write("\t".join(row) + "\n")
            print("\t".join(row[:5]) + f"\n    {old}\n    {new}")
            next_id += 1
    print(f"draw: {len(picks)} rows added to {options.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
