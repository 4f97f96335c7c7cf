#!/usr/bin/env python3
# ============================================================================
# elab_check.py : synthesis lint of one build with gatesyn
# ============================================================================
"""Runs gatesyn lint under the chip rules and passes only on a clean run.

A pass needs exit code 0, a run record whose end is 'pass' and no ERROR
line in the output. Anything else, a missing tool included, fails.
"""
import argparse
import json
import os
import subprocess
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--record", required=True)
    parser.add_argument("--blackbox", action="append", default=[])
    args = parser.parse_args()

    if not os.path.isfile(args.filelist):
        print(f"FAIL elab: missing file list {args.filelist}")
        return 1
    if os.path.exists(args.record):
        os.remove(args.record)

    command = ["gatesyn", "--run-record", args.record, "lint",
               "--top", args.top, "--rules", "chip", "--no-latches"]
    for module in args.blackbox:
        command += ["--blackbox", module]
    command += ["-F", args.filelist]
    print(" ".join(command), flush=True)

    try:
        run = subprocess.run(command, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True)
    except OSError as error:
        print(f"FAIL elab: cannot run gatesyn: {error}")
        return 1
    print(run.stdout, end="")

    try:
        with open(args.record) as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"FAIL elab: no readable run record: {error}")
        return 1

    problems = []
    if run.returncode != 0:
        problems.append(f"exit code {run.returncode}")
    if record.get("end") != "pass" or record.get("exit_code") != run.returncode:
        problems.append(f"run record ends '{record.get('end')}' "
                        f"({record.get('cause', 'no cause given')})")
    if any(line.startswith("ERROR") for line in run.stdout.splitlines()):
        problems.append("ERROR in output")
    if problems:
        print("FAIL elab: " + "; ".join(problems))
        return 1
    print(f"PASS elab: {record.get('claim', '')}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
