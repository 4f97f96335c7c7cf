#!/usr/bin/env python3
# ============================================================================
# synth_unit.py : gatesyn run of one top and its timing summary
# ============================================================================
"""Synthesizes one top with synth.tcl, then reads its reports.

A pass needs exit code 0, a run record that ends 'pass', every report
section parsed and no negative slack by gatesyn's estimate of the layout.
With --table the summaries of several tops are put into one table.
"""
import argparse
import json
import os
import re
import subprocess
import sys

SCRIPT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "synth.tcl")
PATH_SCRIPT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "synth_path.tcl")
PATHS_SHOWN = 3

# ----------------------------------------------------------------------------
# Report patterns
# ----------------------------------------------------------------------------
CLOCK_NOTE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
    r"the clock of ([0-9.]+) ps is (?:met with ([0-9.]+) ps to spare|missed by ([0-9.]+) ps)")
LATEST_NOTE = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to ([^\s,;]+)")
RESULT_LINE = re.compile(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at \S+, arrives at ([-0-9.]+), "
    r"is needed at ([-0-9.]+), slack ([-0-9.]+)$")
ESTIMATE_ROW = re.compile(r"^\s+[-0-9.]+\s+[-0-9.]+\s+[-0-9.]+\s+\d+\s+(\S+) \((.*)\)$")
CHECK_END = re.compile(r"^Endpoint (\S+), slack ([-0-9.]+)$")
CHECK_START = re.compile(r"^Startpoint (\S+), ")
FANOUT_ROW = re.compile(r"^\s*(\d+)  (\S.*)$")
# A register is a flip-flop or latch of the ASAP7 sequential library. The
# instance names of the flat netlist keep the hierarchy, joined by dots.
REGISTER_CELL = re.compile(r"^\s*((?:DFF|DHL|DLL|ASYNC_DFF)\S*)\s+(\\\S+|\S+)\s*\(")
WIDE_NETS_SHOWN = 10
CHECK_ROW = re.compile(r"^\s+[-0-9.]+\s+[-0-9.]+\s+[v^]\s.*\s(\S+)/(\S+) -> \S+ \((\S+)\) \S+$")


class ReportError(Exception):
    pass


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}")


# ----------------------------------------------------------------------------
# Parsers
# ----------------------------------------------------------------------------
def parse_log(text):
    match = CLOCK_NOTE.search(text)
    if not match:
        raise ReportError("no cells, area and slack note (FLOW-040) in the log")
    cells, registers, area, period, spare, missed = match.groups()
    slack = float(spare) if spare is not None else -float(missed)
    latest = LATEST_NOTE.search(text)
    if not latest:
        raise ReportError("no latest path note (FLOW-046) in the log")
    return {"cells": int(cells), "registers": int(registers), "area": float(area),
            "period": float(period), "slack": slack,
            "latest": {"start": latest.group(1), "end": latest.group(2)}}


def parse_results(text):
    values = {}
    for line in text.splitlines():
        match = RESULT_LINE.match(line.strip())
        if match:
            values[match.group(1)] = match.group(2)
    for key in ("cells", "area", "worst slack"):
        if key not in values:
            raise ReportError(f"results report has no '{key}' line")
    try:
        ideal = float(values["worst slack"])
    except ValueError:
        raise ReportError(f"results report: worst slack '{values['worst slack']}'")
    return {"ideal_slack": ideal}


def parse_estimate(text):
    paths = []
    current = None
    for line in text.splitlines():
        match = ESTIMATE_PATH.match(line)
        if match:
            start, end, _, _, slack = match.groups()
            current = {"start": start, "end": end, "slack": float(slack), "cells": []}
            paths.append(current)
            continue
        if current is None:
            continue
        row = ESTIMATE_ROW.match(line)
        if row:
            current["cells"].append(row.group(1))
        elif not line.strip() or line.strip().startswith("arrival"):
            if not line.strip():
                current = None
        else:
            raise ReportError(f"estimate report: unparsed line '{line.strip()}'")
    if not paths:
        raise ReportError("estimate report holds no path")
    for path in paths:
        if not path["cells"]:
            raise ReportError(f"estimate report: path to {path['end']} lists no cell")
        # The first row is the launching register or the port driver.
        path["depth"] = len(path["cells"]) - 1
    return sorted(paths, key=lambda path: path["slack"])


def parse_checks(text):
    paths = []
    current = None
    for line in text.splitlines():
        match = CHECK_END.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)),
                       "start": None, "cells": []}
            paths.append(current)
            continue
        if current is None:
            continue
        start = CHECK_START.match(line)
        if start:
            current["start"] = start.group(1)
            continue
        row = CHECK_ROW.match(line)
        if row and row.group(2) not in ("CLK", "CK"):
            current["cells"].append(row.group(3))
    if not paths:
        raise ReportError("timing report holds no path")
    for path in paths:
        if path["start"] is None:
            raise ReportError(f"timing report: path to {path['end']} has no start point")
        path["depth"] = len(path["cells"])
    return paths


def count_registers(path, expected):
    """Registers of the flat netlist by first level of hierarchy."""
    counts = {}
    try:
        with open(path) as handle:
            for line in handle:
                match = REGISTER_CELL.match(line)
                if not match:
                    continue
                name = match.group(2).lstrip("\\")
                block = name.split(".")[0] if "." in name else "(own registers)"
                counts[block] = counts.get(block, 0) + 1
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}")
    total = sum(counts.values())
    if total != expected:
        raise ReportError(f"netlist holds {total} registers, the log {expected}")
    return counts


def write_registers(path, top, counts):
    lines = [f"Registers of {top} by block", ""]
    for block in sorted(counts):
        lines.append(f"{block:40s}  {counts[block]:8d}")
    lines.append(f"{'total':40s}  {sum(counts.values()):8d}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def parse_fanout(text):
    nets = []
    for line in text.splitlines():
        match = FANOUT_ROW.match(line)
        if not match:
            raise ReportError(f"fan-out report: unparsed line '{line.strip()}'")
        nets.append({"fanout": int(match.group(1)), "source": match.group(2)})
    if not nets:
        raise ReportError("fan-out report holds no net")
    return nets


def trace_path(args, startpoint, endpoint):
    """Cells of one path, timed on the written netlist."""
    command = ["gatesyn", PATH_SCRIPT, args.top, os.path.join(args.out, "netlist.v"),
               args.sdc, startpoint, endpoint]
    run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                         text=True, timeout=args.limit)
    with open(os.path.join(args.out, "latest_path.txt"), "w") as handle:
        handle.write(run.stdout)
    if run.returncode != 0:
        raise ReportError(f"timing of the latest path failed, exit code {run.returncode}")
    paths = parse_checks(run.stdout)
    if paths[0]["end"] != endpoint:
        raise ReportError(f"timing of the latest path ends at {paths[0]['end']}")
    return paths[0]


def worst_paths(args, estimate, latest, slack):
    shown = []
    for path in estimate:
        if path["end"] not in [item["end"] for item in shown]:
            shown.append(path)
    known = [path for path in shown if path["end"] == latest["end"]]
    if not known:
        # The estimate of the whole found a later path than the modules it
        # reports, so that path leads, with the slack of the whole and the
        # cells that a timing of the netlist finds.
        traced = trace_path(args, latest["start"], latest["end"])
        cells = ["start"] + traced["cells"]
        shown.insert(0, dict(start=latest["start"], end=latest["end"], slack=slack,
                             depth=traced["depth"], cells=cells))
    return shown[:PATHS_SHOWN]


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------
def logic_nets(nets):
    """Tie cell outputs are split by layout, not buffered, so they are left out."""
    return [item for item in nets if not item["source"].endswith("(constant)")]


def write_report(path, top, summary):
    lines = [f"Synthesis of {top}", ""]
    lines.append(f"cells                 {summary['cells']}")
    lines.append(f"registers             {summary['registers']}")
    lines.append(f"area (um2)            {summary['area']:.1f}")
    lines.append(f"clock period (ps)     {summary['period']:.0f}")
    lines.append(f"worst slack (ps)      {summary['slack']:.0f}  (estimate of the layout)")
    lines.append(f"ideal slack (ps)      {summary['ideal_slack']:.0f}  "
                 "(ideal clock, wires by fan-out, no repair)")
    lines.append("")
    lines.append("Worst paths by the estimate of the layout:")
    for index, item in enumerate(summary["paths"], 1):
        lines.append(f"  {index}. {item['start']} -> {item['end']}")
        lines.append(f"     slack {item['slack']:.0f} ps, depth {item['depth']} cells")
        if item["cells"]:
            lines.append(f"     {' '.join(item['cells'][1:])}")
    lines.append("")
    lines.append("Worst paths by ideal clock and unrepaired wires:")
    for index, item in enumerate(summary["ideal_paths"], 1):
        lines.append(f"  {index}. {item['start']} -> {item['end']}")
        lines.append(f"     slack {item['slack']:.0f} ps, depth {item['depth']} cells")
    lines.append("")
    lines.append("Nets of the largest fan-out, clocks and tie cells left out, by source:")
    for item in logic_nets(summary["wide_nets"])[:WIDE_NETS_SHOWN]:
        lines.append(f"  {item['fanout']:8d}  {item['source']}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def run_unit(args):
    os.makedirs(args.out, exist_ok=True)
    record_path = os.path.join(args.out, "run.json")
    summary_path = os.path.join(args.out, "summary.json")
    for stale in (record_path, summary_path):
        if os.path.exists(stale):
            os.remove(stale)

    command = ["gatesyn", "--run-record", record_path, SCRIPT,
               args.top, args.filelist, args.out, args.sdc]
    print(" ".join(command), flush=True)
    log_path = os.path.join(args.out, "synth.log")
    try:
        with open(log_path, "w") as log:
            run = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                 text=True, timeout=args.limit)
    except subprocess.TimeoutExpired:
        print(f"FAIL synth {args.top}: no result within {args.limit} s")
        return 1
    except OSError as error:
        print(f"FAIL synth {args.top}: cannot run gatesyn: {error}")
        return 1
    log_text = read_text(log_path)
    errors = [line for line in log_text.splitlines() if line.startswith("ERROR")]
    for line in errors:
        print(line)
    if run.returncode != 0:
        print(f"FAIL synth {args.top}: exit code {run.returncode} ({log_path})")
        return 1

    try:
        record = json.loads(read_text(record_path))
    except ValueError as error:
        print(f"FAIL synth {args.top}: no readable run record: {error}")
        return 1
    if record.get("end") != "pass" or record.get("exit_code") != run.returncode:
        print(f"FAIL synth {args.top}: run record ends '{record.get('end')}'")
        return 1
    if errors:
        print(f"FAIL synth {args.top}: ERROR in the log")
        return 1

    try:
        summary = parse_log(log_text)
        summary.update(parse_results(read_text(os.path.join(args.out, "results.txt"))))
        estimate = parse_estimate(read_text(os.path.join(args.out, "estimate.txt")))
        checks = parse_checks(read_text(os.path.join(args.out, "timing.txt")))
        summary["wide_nets"] = parse_fanout(read_text(os.path.join(args.out, "fanout.txt")))
        summary["registers_by_block"] = count_registers(
            os.path.join(args.out, "netlist.v"), summary["registers"])
    except ReportError as error:
        print(f"FAIL synth {args.top}: {error}")
        return 1

    try:
        summary["paths"] = worst_paths(args, estimate, summary["latest"], summary["slack"])
    except (ReportError, OSError, subprocess.TimeoutExpired) as error:
        print(f"FAIL synth {args.top}: {error}")
        return 1
    summary["ideal_paths"] = checks[:PATHS_SHOWN]
    summary["top"] = args.top
    summary["pass"] = summary["slack"] >= 0
    write_report(os.path.join(args.out, "report.txt"), args.top, summary)
    write_registers(os.path.join(args.out, "registers.txt"), args.top,
                    summary["registers_by_block"])
    with open(summary_path, "w") as handle:
        json.dump(summary, handle, indent=1)

    print(open(os.path.join(args.out, "report.txt")).read(), end="")
    verdict = "PASS" if summary["pass"] else "FAIL"
    print(f"{verdict} synth {args.top}: slack {summary['slack']:.0f} ps, "
          f"{summary['cells']} cells, area {summary['area']:.1f} um2")
    return 0 if summary["pass"] else 1


# ----------------------------------------------------------------------------
# Summary table
# ----------------------------------------------------------------------------
def write_table(args):
    header = ("unit", "cells", "area um2", "slack ps", "ideal ps", "worst path", "result")
    rows = []
    wide_nets = []
    failed = 0
    for top in args.tops:
        path = os.path.join(args.table, top, "summary.json")
        try:
            summary = json.loads(read_text(path))
        except (ReportError, ValueError):
            rows.append((top, "-", "-", "-", "-", "no result", "FAIL"))
            failed += 1
            continue
        worst = summary["paths"][0]
        for item in logic_nets(summary.get("wide_nets", [])):
            wide_nets.append((item["fanout"], top, item["source"]))
        rows.append((top, str(summary["cells"]), f"{summary['area']:.1f}",
                     f"{summary['slack']:.0f}", f"{summary['ideal_slack']:.0f}",
                     f"{worst['start']} -> {worst['end']}",
                     "PASS" if summary["pass"] else "FAIL"))
        failed += 0 if summary["pass"] else 1
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    text = "\n".join(lines) + "\n"
    if wide_nets:
        # A net of the whole block also appears in its unit, so the
        # largest fan-outs are listed for each top on its own.
        text += "\nNets of the largest fan-out, clocks and tie cells left out:\n"
        for top in args.tops:
            listed = [item for item in wide_nets if item[1] == top]
            for fanout, _, source in sorted(listed, reverse=True)[:WIDE_NETS_SHOWN]:
                text += f"{top:16s}  {fanout:8d}  {source}\n"
    with open(os.path.join(args.table, "summary.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top")
    parser.add_argument("--filelist")
    parser.add_argument("--sdc")
    parser.add_argument("--out")
    parser.add_argument("--limit", type=int, default=3600)
    parser.add_argument("--table", help="build folder whose summaries form a table")
    parser.add_argument("tops", nargs="*")
    args = parser.parse_args()
    if args.table:
        return write_table(args)
    for name in ("top", "filelist", "sdc", "out"):
        if getattr(args, name) is None:
            parser.error(f"--{name} is needed")
    return run_unit(args)


if __name__ == "__main__":
    sys.exit(main())
