#!/usr/bin/env python3
# ============================================================================
# follow.py : follows moved mutant lines and drops gone ones
# ============================================================================
"""Points each row of the mutant table at the line that now holds its text."""
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from draw import COLUMNS, read_table  # noqa: E402


def places(path, old):
    """Line numbers of path whose stripped text equals old."""
    found = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            if raw.rstrip("\n").replace("\t", "    ").strip() == old:
                found.append(number)
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    args = parser.parse_args()

    with open(args.table) as handle:
        header = [line for line in handle.read().splitlines() if line.startswith("#")]
    kept = []
    for row in read_table(args.table):
        path = os.path.join(args.root, row["file"])
        found = places(path, row["old"]) if os.path.isfile(path) else []
        if not found:
            print(f"gone   {row['id']}  {row['file']}:{row['line']}")
            continue
        line = int(row["line"])
        # the nearest of several places is only a guess, to be checked by hand
        if line not in found:
            nearest = min(found, key=lambda number: abs(number - line))
            guess = "  (guess, the text stands on several lines)" if len(found) > 1 else ""
            print(f"moved  {row['id']}  {row['file']}:{line} -> {nearest}{guess}")
            row["line"] = str(nearest)
        kept.append(row)

    with open(args.table, "w") as handle:
        handle.write("\n".join(header + ["\t".join(COLUMNS)]) + "\n")
        for row in kept:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
