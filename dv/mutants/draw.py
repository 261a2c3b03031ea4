#!/usr/bin/env python3
"""Draw RTL lines for mutants and append one row per mutant to mutants.tsv."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
RANDOM_SOURCE = HERE / "random_source.bin"

HEADER_NOTE = (
    "# Deliberate test bugs. run.py applies each row to a copy of rtl/ under build/mutants/<id>/, "
    "never to rtl/ itself. The target of a kill row must fail on the copy, the target of an "
    "equivalent row is a proof that must pass, and a waived row may survive.\n"
)
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "target", "disposition", "reason"]

SKIP = re.compile(
    r"^\s*(//|$|`|module\b|endmodule\b|import\b|input\b|output\b|inout\b|logic\b|wire\b|bit\b|"
    r"int\b|localparam\b|parameter\b|typedef\b|function\b|endfunction\b|return\b|generate\b|"
    r"endgenerate\b|begin\b|end\b|endcase\b|default\s*:|always_ff\b|always_comb\b|always\b|"
    r"\)|\(|lao_\w+\s*(#|\w+\s*\()|\.\w+\s*\()"
)
CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|valid|ready|rst_n|pop\b|drop|armed|carry|window|done|overrun|event|open|"
    r"strobe|clear|full|count|meas|tload"
)


def swap_pair(text, first, second):
    """Swap the first occurrence of either token."""
    i, j = text.find(first), text.find(second)
    if i < 0 and j < 0:
        return None
    if j < 0 or (0 <= i < j):
        return text[:i] + second + text[i + len(first):]
    return text[:j] + first + text[j + len(second):]


def op_equality(text):
    return swap_pair(text, "==", "!=")


def op_compare(text):
    code = text.split("<=", 1)[1] if re.search(r"^\s*[\w.\[\]]+\s*<=", text) else text
    for old, new in ((" < ", " <= "), (" > ", " >= "), (" >= ", " > ")):
        if old in code:
            return text.replace(code, code.replace(old, new, 1), 1)
    return None


def op_add_sub(text):
    m = re.search(r"(?<=\S) ([+-]) (?=\S)", text)
    if not m:
        return None
    swapped = "-" if m.group(1) == "+" else "+"
    return text[:m.start(1)] + swapped + text[m.end(1):]


def op_logic(text):
    for first, second in (("&&", "||"), (" & ", " | ")):
        result = swap_pair(text, first, second)
        if result is not None:
            return result
    return None


def op_invert(text):
    m = re.search(r"\bif \((.*)\)(\s*(begin)?\s*)$", text)
    if m:
        return text[:m.start(1)] + "!(" + m.group(1) + ")" + text[m.end(1):]
    m = re.search(r"=\s*(.+?)\s*\?", text)
    if m:
        return text[:m.start(1)] + "!(" + m.group(1) + ")" + text[m.end(1):]
    return None


def op_constant(text):
    for old, new in (("1'b1", "1'b0"), ("1'b0", "1'b1"), ("'0", "'1"), ("'1", "'0")):
        if old in text:
            return text.replace(old, new, 1)
    m = re.search(r"\b(\d+)'d(\d+)\b", text)
    if m:
        value = int(m.group(2)) ^ 1
        return text[:m.start(2)] + str(value) + text[m.end(2):]
    return None


def op_drop_reset(text):
    if re.search(r"<=\s*('0|'1|1'b0|1'b1|\d+'d0)\s*;", text):
        return re.sub(r"\S.*$", ";", text)
    return None


def op_ternary(text):
    m = re.search(r"\?\s*([^:?]+?)\s*:\s*([^;?]+?)\s*;", text)
    if not m:
        return None
    return text[:m.start(1)] + m.group(2) + text[m.end(1):m.start(2)] + m.group(1) + text[m.end(2):]


OPERATORS = [op_equality, op_compare, op_add_sub, op_logic, op_invert, op_constant, op_drop_reset,
             op_ternary]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    global TABLE
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--target", required=True, help="make target that should kill the mutants")
    parser.add_argument("--min-control", type=int, default=1)
    parser.add_argument("--control", type=int, help="exact number of control rows")
    parser.add_argument("--table", type=Path, default=TABLE,
                        help="mutant table, one per block (the tracking block's by default)")
    parser.add_argument("files", nargs="+", help="RTL files, relative to the repository")
    args = parser.parse_args()
    TABLE = args.table.resolve()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for name in args.files:
        path = (ROOT / name).resolve()
        relative = path.relative_to(ROOT / "rtl").as_posix()
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.match(text) or "\t" in text or (relative, str(number)) in taken:
                continue
            candidates.append(f"{relative}\t{number}")

    # shuf with a committed random source gives the same draw on every machine
    drawn = subprocess.run(
        ["shuf", f"--random-source={RANDOM_SOURCE}"],
        input="\n".join(candidates) + "\n", capture_output=True, text=True, check=True,
    ).stdout.split("\n")

    chosen = []
    for entry in filter(None, drawn):
        relative, number = entry.split("\t")
        text = (ROOT / "rtl" / relative).read_text().splitlines()[int(number) - 1]
        for operator in OPERATORS:
            new = operator(text)
            if new is not None and new != text:
                break
        else:
            continue
        kind = "control" if CONTROL_WORDS.search(text) else "datapath"
        controls = sum(1 for row in chosen if row["kind"] == "control")
        left = args.count - len(chosen)
        if args.control is not None:
            wanted = args.control if kind == "control" else args.count - args.control
            if sum(1 for row in chosen if row["kind"] == kind) >= wanted:
                continue
        elif kind == "datapath" and args.min_control - controls >= left:
            continue
        chosen.append({"unit": args.unit, "file": relative, "line": number, "kind": kind,
                       "old": text, "new": new, "target": args.target, "disposition": "kill",
                       "reason": ""})
        if len(chosen) == args.count:
            break

    if len(chosen) < args.count:
        sys.exit(f"draw: only {len(chosen)} of {args.count} mutants found")

    existing = sum(1 for row in rows if row["unit"] == args.unit)
    new_file = not TABLE.exists()
    with TABLE.open("a") as table:
        if new_file:
            table.write(HEADER_NOTE)
            table.write("\t".join(COLUMNS) + "\n")
        for offset, row in enumerate(chosen, start=1):
            row["id"] = f"{args.unit}-{existing + offset:03d}"
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"{row['id']}: {row['file']}:{row['line']} ({row['kind']})")


if __name__ == "__main__":
    main()
