#!/usr/bin/env python3
# ============================================================================
# draw.py : draws one-line RTL mutants of a unit
# ============================================================================
"""Draws COUNT lines of a unit's RTL with shuf and appends one mutant a line."""
import argparse
import hashlib
import os
import random
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
DECLARATION = re.compile(
    r"^\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|byte|int|integer|"
    r"localparam|parameter|typedef|import|package|endpackage|interface|endinterface|"
    r"modport|function|endfunction|task|endtask|genvar|generate|endgenerate|`)\b")
CONTROL = re.compile(
    r"\b(if|else|case|unique|priority)\b|(state|valid|ready|vld|rdy|enable|_en\b|busy|"
    r"full|empty|stall|grant|req|ack|credit|count|ptr|rst_n|done|pending|hit|miss)",
    re.IGNORECASE)
COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test"]


def read_operators(path):
    operators = []
    with open(path) as handle:
        for raw in handle:
            if raw.startswith("#") or not raw.strip():
                continue
            name, pattern, replacement = raw.rstrip("\n").split("\t")
            operators.append((name, re.compile(pattern), replacement))
    return operators


def code_lines(path):
    """Yields (number, text, code) of lines that hold code, comments cut."""
    in_block = False
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n").replace("\t", "    ")
            code = text
            if in_block:
                if "*/" not in code:
                    continue
                code = code.split("*/", 1)[1]
                in_block = False
            code = re.sub(r"/\*.*?\*/", "", code)
            if "/*" in code:
                code, in_block = code.split("/*", 1)[0], True
            code = code.split("//", 1)[0].rstrip()
            if code.strip() and not DECLARATION.match(code):
                yield number, text, code


def flip(literal):
    width, rest = literal.split("'")
    base = {"b": 2, "d": 10, "h": 16}[rest[0].lower()]
    digits = rest[1:].replace("_", "")
    value = int(digits, base) ^ 1
    shown = {2: "b", 10: "d", 16: "x"}[base]
    return f"{width}'{rest[0]}{value:0{len(digits)}{shown}}" if base != 10 else \
        f"{width}'{rest[0]}{value}"


def mutations(code, operators):
    """Yields (operator, new code) for every place an operator applies."""
    for name, pattern, replacement in operators:
        for match in pattern.finditer(code):
            new = flip(match.group(0)) if replacement == "@flip" else match.expand(replacement)
            yield name, code[:match.start()] + new + code[match.end():]


def shuffled(items, source):
    """Orders items with shuf and the given random source."""
    if not items:
        return []
    text = "".join(f"{index}\n" for index in range(len(items)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


# The random source depends only on the seed and the unit, so a draw can be
# repeated.
def random_source(seed, unit, folder):
    path = os.path.join(folder, f"random-{seed}-{unit}")
    block = hashlib.sha256(f"{seed}:{unit}".encode()).digest()
    with open(path, "wb") as handle:
        for _ in range(32768):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    return path


def read_table(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    rows = [line.split("\t") for line in lines if line and not line.startswith("#")]
    if not rows or rows[0] != COLUMNS:
        raise SystemExit(f"{path}: column header must be {' '.join(COLUMNS)}")
    return [dict(zip(COLUMNS, row)) for row in rows[1:]]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--operators", default=os.path.join(HERE, "operators.txt"))
    args = parser.parse_args()

    operators = read_operators(args.operators)
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    folder = os.path.join("rtl", args.unit)
    files = sorted(name for name in os.listdir(os.path.join(args.root, folder))
                   if name.endswith(".sv") and not name.endswith("_chk.sv"))

    control, data = [], []
    for name in files:
        relative = f"{folder}/{name}"
        for number, text, code in code_lines(os.path.join(args.root, relative)):
            if (relative, str(number)) in taken or not any(mutations(code, operators)):
                continue
            (control if CONTROL.search(code) else data).append((relative, number, text, code))

    work = os.path.join(args.root, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    source = random_source(args.seed, args.unit, work)
    # half control logic, half the rest
    want_control = (args.count + 1) // 2
    picked = shuffled(control, source)[:want_control]
    picked += shuffled(data, source)[:args.count - len(picked)]
    if len(picked) < args.count:
        picked += shuffled(control, source)[want_control:][:args.count - len(picked)]
    if len(picked) < args.count:
        print(f"only {len(picked)} lines of {args.unit} can be mutated", file=sys.stderr)

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    with open(args.table, "a") as table:
        for relative, number, text, code in picked:
            choices = list(mutations(code, operators))
            chooser = random.Random(f"{args.seed}:{relative}:{number}")
            operator, new_code = chooser.choice(choices)
            old = text.strip()
            tail = text[len(code):] if text.startswith(code) else ""
            new = (new_code + tail).strip()
            row = [f"m{next_id:03d}", args.unit, relative, str(number), operator, old, new, "-"]
            table.write("\t".join(row) + "\n")
            print("\t".join(row))
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
