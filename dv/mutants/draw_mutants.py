#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table.

Lines are drawn with shuf from the unit's RTL files, using the committed random source
random_source.txt, so a draw is repeatable. Comments, blank lines and lines that only declare
(module headers, ports, nets, parameters, begin/end and the like) are never drawn, nor is a line
that no operator below applies to, nor a line already in the table.

Each drawn line gets one fault from this fixed list, chosen by a generator seeded with the file
name and line number:

    ==  to  !=          !=  to  ==          &&  to  ||          ||  to  &&
    &   to  |           |   to  &           +   to  -           -   to  +
    <   to  <=          >   to  >=          swap the arms of ?:
    1'b0 and 1'b1 swapped                   if (c) to if (!(c))
    drop a ~ or a !

Binary + and - inside brackets or on a line with a replication count are left alone, and so
are for-loop headers and generate-if conditions, because changing a width, a bound or the
generated structure gives a build error rather than a fault.

A line is classed as control when it is a branch condition (if, else if, case) or when the
signal it assigns is named like control state: valid, ready, enables, state, counts, pointers,
grants, requests, selects, flags, locks and the like (see CONTROL_WORDS). Every other line is
datapath. The class is a heuristic on names, which is why the unit's own naming matters.

Rows are only ever appended. A row leaves the table by hand, and only when it no longer builds
or its line is gone.
"""

import argparse
import glob
import os
import random
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
TABLE = os.path.join(HERE, "mutants.tsv")
RANDOM_SOURCE = os.path.join(HERE, "random_source.txt")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "target"]

HEADER = """\
# Mutant table: deliberate test bugs. Each row is a one-line fault that run_mutants.py plants in a
# copy of the RTL under build/mutants/<id>/, never in rtl/, to measure whether the named test
# target catches it. Rows are drawn by draw_mutants.py and only ever appended. A row leaves only
# when it no longer builds or its line is gone.
"""

DECLARATION = re.compile(
    r"^(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|for|"
    r"function|endfunction|task|endtask|generate|endgenerate|begin|end|endcase|else|default|"
    r"`include|`define|`ifdef|`ifndef|`else|`endif|`timescale|\)|\.)\b"
)

GENERATE_IF = re.compile(r"^(else\s+)?if\b.*\bbegin\s*:")

CONTROL_WORDS = (
    "valid", "ready", "en", "enable", "state", "busy", "full", "empty", "count", "ptr",
    "pointer", "grant", "req", "request", "sel", "select", "stall", "kill", "lock", "done",
    "start", "last", "first", "pending", "hit", "miss", "match", "credit", "mask", "ack",
    "err", "error", "flag", "advance", "push", "pop", "fire", "idle", "head", "tail", "free",
    "owner", "timer", "watchdog", "poison", "dirty", "retire", "abort", "drop",
)


def strip_comments(lines):
    """Yield (number, code) with comments removed."""
    in_block = False
    for number, text in enumerate(lines, 1):
        code = ""
        index = 0
        while index < len(text):
            if in_block:
                end = text.find("*/", index)
                if end < 0:
                    index = len(text)
                else:
                    in_block = False
                    index = end + 2
            elif text.startswith("//", index):
                break
            elif text.startswith("/*", index):
                in_block = True
                index += 2
            else:
                code += text[index]
                index += 1
        yield number, code.rstrip()


def bracket_depths(code):
    depths = []
    depth = 0
    for char in code:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def operand_before(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]'")


def find_faults(code):
    """Return (operator, start, end, replacement) for every fault that applies to a line."""
    faults = []
    depths = bracket_depths(code)

    def add(name, start, end, replacement):
        faults.append((name, start, end, replacement))

    for match in re.finditer(r"==|!=|&&|\|\|", code):
        swap = {"==": "!=", "!=": "==", "&&": "||", "||": "&&"}[match.group()]
        if code[match.start() - 1: match.start()] in ("=", "!", "<", ">") or code[match.end(): match.end() + 1] == "=":
            continue
        add(match.group() + " to " + swap, match.start(), match.end(), swap)

    for index, char in enumerate(code):
        previous = code[index - 1] if index else ""
        following = code[index + 1] if index + 1 < len(code) else ""
        if char in "&|" and previous != char and following != char and following != "=":
            if operand_before(code, index):
                other = "|" if char == "&" else "&"
                add(char + " to " + other, index, index + 1, other)
        elif char in "+-" and depths[index] == 0 and "{(" not in code and previous != char \
                and following not in (char, ":", "="):
            if operand_before(code, index):
                other = "-" if char == "+" else "+"
                add(char + " to " + other, index, index + 1, other)
        elif char in "<>" and previous not in "<>=!" and following not in "<>=":
            add(char + " to " + char + "=", index, index + 1, char + "=")
        elif char == "~" and following not in "^&|":
            add("drop ~", index, index + 1, "")
        elif char == "!" and following != "=":
            add("drop !", index, index + 1, "")

    for match in re.finditer(r"1'b[01]", code):
        add("flip constant", match.start(), match.end(), "1'b1" if match.group() == "1'b0" else "1'b0")

    match = re.search(r"\bif\s*\(", code)
    if match:
        depth = 0
        for index in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                inner = code[match.end(): index]
                add("invert condition", match.end() - 1, index + 1, "(!(" + inner + "))")
                break

    if code.count("?") == 1 and code.count(":") - code.count("::") >= 1:
        question = code.index("?")
        colon = -1
        depth = 0
        for index in range(question + 1, len(code)):
            depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(code[index], 0)
            if depth < 0:
                break
            if depth == 0 and code[index] == ":":
                colon = index
                break
        if colon > 0:
            end = colon + 1
            depth = 0
            while end < len(code):
                depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(code[end], 0)
                if depth < 0 or (depth == 0 and code[end] in ";,"):
                    break
                end += 1
            first = code[question + 1: colon].strip()
            second = code[colon + 1: end].strip()
            if first and second:
                add("swap ?: arms", question, end, "? " + second + " : " + first)
    return faults


def classify(code):
    stripped = code.strip()
    if re.match(r"^(if|else\s+if|case|casez|casex)\b", stripped):
        return "control"
    target = re.match(r"^(?:assign\s+)?([A-Za-z_][\w]*)", stripped)
    if target and ("<=" in stripped or "=" in stripped):
        words = target.group(1).lower().split("_")
        if any(word.rstrip("qdn0123456789") in CONTROL_WORDS or word in CONTROL_WORDS for word in words):
            return "control"
    return "datapath"


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as table:
        for text in table:
            if text.startswith("#") or not text.strip() or text.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--unit", required=True, help="unit folder under the RTL tree, e.g. fex")
    parser.add_argument("--count", type=int, required=True, help="number of lines to draw")
    parser.add_argument("--target", required=True, help="test target that must catch these faults")
    parser.add_argument("--files", default="*.v", help="file name pattern inside the unit folder")
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--table", default=TABLE)
    args = parser.parse_args()

    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    unit_dir = os.path.join(args.rtl_dir, args.unit)
    files = sorted(
        path for path in glob.glob(os.path.join(unit_dir, "**", args.files), recursive=True)
        if f"{os.sep}sim{os.sep}" not in path
    )
    print(f"draw: {len(files)} files under {unit_dir}")

    candidates = []
    for path in files:
        relative = os.path.relpath(path, args.rtl_dir)
        with open(path) as source:
            lines = source.read().split("\n")
        for number, code in strip_comments(lines):
            stripped = code.strip()
            original = lines[number - 1]
            if not stripped or "\t" in original or "/*" in original or "*/" in original:
                continue
            if DECLARATION.match(stripped) or GENERATE_IF.match(stripped):
                continue
            if (relative, str(number)) in taken or not find_faults(code):
                continue
            candidates.append(f"{relative}:{number}")
    print(f"draw: {len(candidates)} candidate lines")
    if len(candidates) < args.count:
        sys.exit(f"draw: only {len(candidates)} candidates for {args.count} lines")

    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as listing:
        listing.write("\n".join(candidates) + "\n")
    try:
        drawn = subprocess.run(
            ["shuf", "-n", str(args.count), f"--random-source={RANDOM_SOURCE}", listing.name],
            check=True, capture_output=True, text=True,
        ).stdout.split()
    finally:
        os.unlink(listing.name)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for entry in drawn:
        relative, number = entry.rsplit(":", 1)
        with open(os.path.join(args.rtl_dir, relative)) as source:
            text = source.read().split("\n")[int(number) - 1]
        code = dict(strip_comments([text]))[1]
        faults = find_faults(code)
        name, start, end, replacement = random.Random(f"{relative}:{number}").choice(faults)
        old = text.strip()
        new = (text[:start] + replacement + text[end:]).strip()
        row = [f"M{next_id:03d}", args.unit, relative, number, classify(code), old, new, args.target]
        new_rows.append("\t".join(row))
        print(f"draw: M{next_id:03d} {relative}:{number} {row[4]} ({name})")
        next_id += 1

    exists = os.path.exists(args.table)
    with open(args.table, "a") as table:
        if not exists:
            table.write(HEADER + "\t".join(COLUMNS) + "\n")
        table.write("\n".join(new_rows) + "\n")
    print(f"draw: appended {len(new_rows)} rows to {args.table}")


if __name__ == "__main__":
    main()
