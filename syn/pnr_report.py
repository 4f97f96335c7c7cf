#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : per-unit layout results table
# ============================================================================
"""Reads the layout reports of each unit and prints one table.

A unit passes when its flow ran to the end, its sign-off report has every
section, both corners have no negative setup or hold slack, the router left
no violation and no open net, and the routed netlist was proved equal to
the RTL.
A missing report, section or result fails the unit.
"""
import argparse
import os
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
SECTIONS = ["cells", "macros", "area_um2", "unrouted_nets"] + \
    [f"{kind}_slack_ps_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
VIOLATIONS = re.compile(r"Number of violations = (\d+)")


class Missing(Exception):
    pass


def read(path):
    try:
        with open(path, errors="replace") as handle:
            return handle.read()
    except OSError:
        raise Missing(f"no {path}")


def signoff(folder, unit):
    path = os.path.join(folder, unit, "reports", PLATFORM, unit, VARIANT, "ebl_signoff.rpt")
    values = {}
    for line in read(path).splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise Missing(f"{path}: unparsed line '{line}'")
        try:
            values[fields[0]] = float(fields[1])
        except ValueError:
            raise Missing(f"{path}: '{fields[1]}' is not a number")
    for section in SECTIONS:
        if section not in values:
            raise Missing(f"{path}: no {section}")
    return values


def route_violations(folder, unit):
    """Violations left after the router's last iteration."""
    path = os.path.join(folder, unit, "logs", PLATFORM, unit, VARIANT, "5_2_route.log")
    counts = VIOLATIONS.findall(read(path))
    if not counts:
        raise Missing(f"{path}: no violation count")
    return int(counts[-1])


def result(folder, name):
    path = os.path.join(folder, f"{name}.result")
    try:
        return read(path).strip()
    except Missing:
        return "not run"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "cells", "area um2", "setup WC", "hold WC", "setup BC", "hold BC",
              "DRC", "unrouted", "equivalence", "result"]
    rows = []
    notes = []
    failed = 0
    for unit in args.units:
        equivalence = result(args.dir, f"{unit}.equiv")
        try:
            drc = route_violations(args.dir, unit)
        except Missing as error:
            drc = None
            notes.append(f"{unit}: {error}")
        try:
            values = signoff(args.dir, unit)
        except Missing as error:
            notes.append(f"{unit}: {error}")
            values = None
        if values is None or drc is None:
            rows.append([unit] + ["-"] * 6 + ["-" if drc is None else str(drc), "-",
                                              equivalence, "FAIL"])
            failed += 1
            continue
        slacks = [values[f"{kind}_slack_ps_{corner}"] for corner in CORNERS
                  for kind in ("setup", "hold")]
        good = (min(slacks) >= 0 and drc == 0 and values["unrouted_nets"] == 0
                and equivalence == "pass" and result(args.dir, f"{unit}.layout") == "pass")
        failed += 0 if good else 1
        rows.append([unit, f"{values['cells']:.0f}", f"{values['area_um2']:.0f}"] +
                    [f"{slack:.0f}" for slack in slacks] +
                    [str(drc), f"{values['unrouted_nets']:.0f}", equivalence,
                     "PASS" if good else "FAIL"])

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print()
    commit = os.path.join(args.dir, "commit")
    if os.path.isfile(commit):
        print(f"commit: {read(commit).strip()}")
    else:
        print("commit: not recorded (the layout was not run by one call of make pnr)")
    print(f"gate level: {result(args.dir, 'gate')}")
    for note in notes:
        print(f"FAIL  {note}")
    failed += 0 if result(args.dir, "gate") == "pass" else 1
    print(f"{len(args.units) + 1 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
