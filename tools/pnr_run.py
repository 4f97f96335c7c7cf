#!/usr/bin/env python3
# ============================================================================
# pnr_run.py : gatesyn, laypnr, eqcheck and Poppy steps of make pnr
# ============================================================================
"""Runs one step of the layout flow and exits 0 only if it passed.

  synth   gatesyn on ebl_hif at the layout build, units kept with their ports,
          twice where a unit keeps all its registers
  layout  the stock flow on laypnr for one unit
  equiv   eqcheck of one routed unit against the RTL
  gate    Poppy on the flat netlist with one top-level test
"""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys

TOOLS = os.path.dirname(os.path.abspath(__file__))
SYNTH_SCRIPT = os.path.join(TOOLS, "pnr_synth.tcl")
ROUTED_REPAIR = os.path.join(TOOLS, "pnr_routed_repair.tcl")


def env_list(name):
    value = os.environ.get(name, "").split()
    if not value:
        raise SystemExit(f"FAIL {name} is not set")
    return value


def run(command, log_path, limit, cwd=None, env=None):
    print(" ".join(command), flush=True)
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    cwd=cwd, env=env, timeout=limit)
    except subprocess.TimeoutExpired:
        print(f"FAIL no result within {limit} s ({log_path})")
        return None
    except OSError as error:
        print(f"FAIL cannot run {command[0]}: {error}")
        return None
    return result.returncode


# ----------------------------------------------------------------------------
# Synthesis of the layout build
# ----------------------------------------------------------------------------
MODULE = re.compile(r"^module\s+(\\\S+\s|[A-Za-z_][\w$]*)", re.MULTILINE)
INSTANCE = re.compile(r"^\s+(\\\S+\s|[A-Za-z_][\w$]*)\s+(?:#\(.*?\)\s*)?(\\\S+\s|[A-Za-z_][\w$]*)\s*\(",
                      re.MULTILINE)


def split_modules(text):
    modules = {}
    starts = [match for match in MODULE.finditer(text)]
    for index, match in enumerate(starts):
        end = text.find("endmodule", match.start())
        if end < 0:
            raise SystemExit(f"FAIL module {match.group(1)} has no endmodule")
        modules[match.group(1).strip()] = text[match.start():end + len("endmodule")] + "\n"
    return modules


def unit_text(modules, unit):
    """The unit's module with every module below it, lowest first."""
    order = []

    def visit(name):
        if name in order:
            return
        for child, _ in INSTANCE.findall(modules[name]):
            child = child.strip()
            if child in modules and child != name:
                visit(child)
        order.append(name)

    visit(unit)
    return "".join(modules[name] for name in order)


def write_references(args):
    """RTL of the block with all units but one as boxes, one per unit.

    They are written just before synthesis reads the same sources, so that
    both come from one state of the RTL.
    """
    for unit in args.units:
        folder = os.path.join(args.out, "references", unit)
        os.makedirs(folder, exist_ok=True)
        command = ["gatesyn", "ref", "--top", "ebl_hif", "--ignore-assertions",
                   "--findings", os.path.join(folder, "reference.findings"),
                   "-o", os.path.join(folder, "reference.v")]
        for parameter in args.parameters:
            command += ["-G", parameter]
        for define in env_list("SYNTH_DEFINES"):
            command += ["-D", define]
        for lib in env_list("SYNTH_MACRO_LIBS"):
            command += ["--lib", lib]
        for other in args.units:
            if other != unit:
                command += ["--blackbox", other]
        command += ["-F", args.filelist]
        if run(command, os.path.join(folder, "reference.log"), args.limit) != 0:
            print(f"FAIL reference of {unit} ({folder}/reference.log)")
            return False
    return True


def synthesize(args, out, keep_units, borders):
    """One gatesyn run of the script; the modules of its netlist, or None."""
    os.makedirs(out, exist_ok=True)
    record_path = os.path.join(out, "run.json")
    if os.path.exists(record_path):
        os.remove(record_path)
    command = ["gatesyn", "--run-record", record_path, SYNTH_SCRIPT, args.filelist, out,
               args.sdc, " ".join(args.parameters), " ".join(args.units), " ".join(keep_units),
               borders]
    code = run(command, os.path.join(out, "synth.log"), args.limit)
    if code != 0:
        print(f"FAIL layout synthesis: exit code {code} ({out}/synth.log)")
        return None
    with open(record_path) as handle:
        record = json.load(handle)
    if record.get("end") != "pass":
        print(f"FAIL layout synthesis: run record ends '{record.get('end')}'")
        return None
    print(record.get("native", ""))
    with open(os.path.join(out, "netlist.v")) as handle:
        modules = split_modules(handle.read())
    for unit in args.units:
        if unit not in modules:
            print(f"FAIL layout synthesis: no module {unit} in the netlist")
            return None
    return modules


def step_synth(args):
    os.makedirs(args.out, exist_ok=True)
    if not write_references(args):
        return 1

    # Kept registers shift the port times of every unit. The second run takes
    # those of a first run without them, so that the other units come out as
    # they would with no kept registers at all.
    borders = ""
    free = None
    if args.keep_registers:
        free_out = os.path.join(args.out, "free")
        free = synthesize(args, free_out, [], "")
        if free is None:
            return 1
        borders = os.path.abspath(os.path.join(free_out, "borders.txt"))
        os.remove(os.path.join(free_out, "netlist_flat.v"))
    modules = synthesize(args, args.out, args.keep_registers, borders)
    if modules is None:
        return 1

    os.makedirs(os.path.join(args.out, "units"), exist_ok=True)
    changed = []
    for unit in args.units:
        text = unit_text(modules, unit)
        with open(os.path.join(args.out, "units", unit + ".v"), "w") as handle:
            handle.write(text)
        if free is not None and unit not in args.keep_registers and text != unit_text(free, unit):
            changed.append(unit)
    if free is not None:
        # for the record only; each unit is laid out and proved from this run
        print(f"registers kept in {' '.join(args.keep_registers)}; other units that differ from "
              f"the run without them: {' '.join(changed) or 'none'}")
    print(f"PASS layout synthesis: {len(args.units)} unit netlists in {args.out}/units")
    return 0


# ----------------------------------------------------------------------------
# Layout of one unit
# ----------------------------------------------------------------------------
def step_layout(args):
    # The flow goes by time stamps, so a new run starts from an empty folder.
    work = os.path.abspath(args.out)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    netlist = os.path.abspath(os.path.join(args.synth, "units", args.unit + ".v"))
    if not os.path.isfile(netlist):
        print(f"FAIL layout {args.unit}: no netlist {netlist}")
        return 1
    laypnr = shutil.which("laypnr")
    flow_home = os.environ.get("FLOW_HOME", "")
    if not laypnr or not os.path.isfile(os.path.join(flow_home, "Makefile")):
        print("FAIL layout: laypnr or the flow in FLOW_HOME is missing")
        return 1
    command = ["make", "--no-print-directory", "-f", os.path.join(flow_home, "Makefile"),
               f"DESIGN_CONFIG={os.path.abspath(args.config)}", f"WORK_HOME={work}",
               f"EBL_UNIT={args.unit}", f"EBL_NETLIST={netlist}",
               f"EBL_SDC={os.path.abspath(args.sdc)}", f"NUM_CORES={args.cores}",
               f"OPENROAD_EXE={laypnr}", f"POST_DETAIL_ROUTE_TCL={ROUTED_REPAIR}"]
    if os.environ.get("PNR_CTS_ARGS"):
        command.append(f"CTS_ARGS={os.environ['PNR_CTS_ARGS']}")
    command += args.settings + ["finish"]
    env = dict(os.environ, TMPDIR="/tmp")
    env.pop("MAKEFLAGS", None)
    env.pop("MFLAGS", None)
    code = run(command, os.path.join(work, "flow.log"), args.limit, cwd=work, env=env)
    final = os.path.join(work, "results", "asap7", args.unit, "base", "6_final.v")
    if code != 0 or not os.path.isfile(final):
        print(f"FAIL layout {args.unit}: exit code {code} ({work}/flow.log)")
        return 1
    print(f"PASS layout {args.unit}: {final}")
    return 0


# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
def job_text(entries):
    lines = []
    for key, value in entries:
        if isinstance(value, list):
            # a list of lists goes one item a line
            lines.append(f"{key}:")
            lines += [f"  - {item}" for item in value]
        else:
            lines.append(f"{key}: {value}")
    return "\n".join(lines) + "\n"


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def unpack_libs(libs, inputs):
    """Plain copies of the Liberty files, since eqcheck reads no gzip."""
    plain = []
    for lib in libs:
        name = os.path.basename(lib)
        if lib.endswith(".gz"):
            name = name[:-3]
            subprocess.run(f"gzip -dc '{lib}' > '{os.path.join(inputs, name)}'", shell=True,
                           check=True)
        else:
            shutil.copyfile(lib, os.path.join(inputs, name))
        plain.append(os.path.join("in", name))
    return plain


def eqcheck(work, entries, limit, cores):
    entries = entries + [("report_json", "report.json"), ("log_file", "eqcheck.log"),
                         ("budget_wall_s", str(limit)), ("threads", str(cores))]
    with open(os.path.join(work, "job.yaml"), "w") as handle:
        handle.write(job_text(entries))
    code = run(["eqcheck", "--config", "job.yaml"], os.path.join(work, "run.log"),
               limit + 120, cwd=work)
    verdict = {0: "equivalent", 1: "not equivalent", 2: "no answer"}.get(code, f"refused ({code})")
    if code != 0:
        verdict += f": {report_reason(work)}"
    with open(os.path.join(work, "verdict.txt"), "w") as handle:
        handle.write(verdict + "\n")
    return code, verdict


def report_reason(work):
    """Why eqcheck gave no pass, with the resources it had used, from its report."""
    try:
        with open(os.path.join(work, "report.json")) as handle:
            report = json.load(handle)
    except (OSError, ValueError) as error:
        return f"no readable report ({error})"
    reasons = report.get("reasons") or []
    codes = ", ".join(str(reason.get("code", "?")) if isinstance(reason, dict) else str(reason)
                      for reason in reasons) or "none"
    used = report.get("resources") or {}
    wall = used.get("wall_s")
    wall = f"{wall:.0f}" if isinstance(wall, (int, float)) else "?"
    return (f"{report.get('why') or 'no reason given'} [reasons: {codes}; "
            f"{wall} s, {used.get('peak_rss_mb', '?')} MB, "
            f"{used.get('hardware_threads', '?')} threads]")


def step_equiv(args):
    """Routed unit against the RTL of the block with the other units boxed.

    The candidate is the block's own glue from the synthesized netlist with
    the routed unit below it. Before that, the routed netlist is checked
    against the unit's synthesized module, which is quick and pins a fault
    on the layout rather than on synthesis.
    """
    # eqcheck wants a real folder and its inputs one folder below.
    work = os.path.realpath(args.out)
    inputs = os.path.join(work, "in")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(inputs)
    libs = unpack_libs(env_list("SYNTH_LIBS") + env_list("SYNTH_MACRO_LIBS"), inputs)
    routed = os.path.join(args.layout, "results", "asap7", args.unit, "base", "6_final.v")
    if not os.path.isfile(routed):
        print(f"FAIL equivalence {args.unit}: no routed netlist {routed}")
        return 1
    shutil.copyfile(routed, os.path.join(inputs, "routed.v"))
    shutil.copyfile(os.path.join(args.synth, "units", args.unit + ".v"),
                    os.path.join(inputs, "synthesized.v"))

    # routed against synthesized
    layout_work = os.path.join(work, "layout")
    os.makedirs(os.path.join(layout_work, "in"))
    for name in ["routed.v", "synthesized.v"] + [os.path.basename(lib) for lib in libs]:
        os.link(os.path.join(inputs, name), os.path.join(layout_work, "in", name))
    code, verdict = eqcheck(layout_work, [
        ("input_paths", "['in/synthesized.v', 'in/routed.v']"),
        ("verilog_design1_top", f"'{args.unit}'"), ("verilog_design2_top", f"'{args.unit}'"),
        ("liberty_files", quoted(libs)), ("registers", "paired"), ("clock", "['clk']")],
        args.limit, args.cores)
    print(f"routed against synthesized: {verdict}")
    if code != 0:
        print(f"FAIL equivalence {args.unit}: routed against synthesized {verdict} "
              f"({layout_work}/run.log)")
        return 1

    for name in ("reference.v", "reference.v.boxes", "reference.findings"):
        source = os.path.join(args.synth, "references", args.unit, name)
        if not os.path.isfile(source):
            print(f"FAIL equivalence {args.unit}: no {source}")
            return 1
        shutil.copyfile(source, os.path.join(inputs, name))

    with open(os.path.join(args.synth, "netlist.v")) as handle:
        modules = split_modules(handle.read())
    with open(os.path.join(inputs, "top.v"), "w") as handle:
        handle.write(modules["ebl_hif"])
    with open(os.path.join(inputs, "reference.findings")) as handle:
        unknowns = any(line.split(" ", 1)[0] in ("x", "undriven", "full_case", "parallel_case")
                       for line in handle)

    golden = ["in/reference.v", "in/reference.v.boxes"]
    candidate = ["in/top.v", "in/routed.v", "in/reference.v.boxes"]
    code, verdict = eqcheck(work, [
        ("input_paths", [quoted(golden), quoted(candidate)]),
        ("verilog_design1_top", "'ebl_hif'"), ("verilog_design2_top", "'ebl_hif'"),
        ("liberty_files", quoted(libs)), ("mode", "replace"),
        ("golden_x", "dont_care" if unknowns else "free"), ("coarse_cells", "true"),
        ("clock", "['clk']")], args.limit, args.cores)
    if code != 0:
        print(f"FAIL equivalence {args.unit}: routed against RTL {verdict} ({work}/run.log)")
        return 1
    note = ", an x of the RTL taken as any value" if unknowns else ""
    print(f"PASS equivalence {args.unit}: routed netlist equal to the RTL{note}")
    return 0


# ----------------------------------------------------------------------------
# Gate-level test
# ----------------------------------------------------------------------------
def step_gate(args):
    work = os.path.abspath(args.out)
    os.makedirs(work, exist_ok=True)

    # The testbench sets the build parameters on the block, so the copy of
    # the netlist declares them; the gates do not read them.
    with open(os.path.join(args.synth, "netlist_flat.v")) as handle:
        text = handle.read()
    header = ", ".join(f"parameter int {name} = {value}"
                       for name, value in (item.split("=") for item in args.parameters))
    text, count = re.subn(r"^module ebl_hif\s*\(", f"module ebl_hif #({header}) (", text,
                          count=1, flags=re.MULTILINE)
    if count != 1:
        print("FAIL gate level: no module ebl_hif in the flat netlist")
        return 1
    netlist = os.path.join(work, "ebl_hif_gates.v")
    with open(netlist, "w") as handle:
        handle.write(text)

    cells = os.path.join(os.environ.get("PLATFORM_DIR", ""), "verilog", "stdcell")
    models = sorted(os.path.join(cells, name) for name in os.listdir(cells)
                    if "RVT" in name or name == "empty.v") if os.path.isdir(cells) else []
    if not models:
        print(f"FAIL gate level: no cell models in {cells}")
        return 1
    defines = [f"-DEBL_{name}={value}" for name, value in (item.split("=") for item in args.parameters)]
    files = os.path.join(work, "files.f")
    with open(files, "w") as handle:
        words = " ".join(args.sources).split()
        for word in words:
            ending = " " if word in ("-F", "-f") else "\n"
            handle.write(word + ending)
        for model in models:
            handle.write(model + "\n")
        handle.write(netlist + "\n")
    command = ["poppy", "sim", "--threads", "1", "-nospecify"] + defines + \
              ["-f", files, "--top", args.top, "--seed", str(args.seed)]
    log_path = os.path.join(work, "sim.log")
    code = run(command, log_path, args.limit)
    with open(log_path, errors="replace") as handle:
        log = handle.read()
    errors = [line for line in log.splitlines() if re.match(r"^(ERROR|FATAL)|.*\$error", line)]
    passed = re.search(r"^\s*EBL_TEST_PASS\b", log, re.MULTILINE)
    known = re.search(r"^EBL_GATE_KNOWN (\d+) cycles", log, re.MULTILINE)
    if code != 0 or errors or not passed or not known or int(known.group(1)) == 0:
        for line in errors[:8]:
            print(line)
        print(f"FAIL gate level: exit code {code}, pass line {'found' if passed else 'missing'}, "
              f"known-output check {known.group(0) if known else 'missing'} ({log_path})")
        return 1
    print(f"PASS gate level: {known.group(0)}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("synth", "layout", "equiv", "gate"))
    parser.add_argument("--filelist")
    parser.add_argument("--sdc")
    parser.add_argument("--out", required=True)
    parser.add_argument("--synth", help="folder of the layout build's synthesis")
    parser.add_argument("--layout", help="work folder of the unit's layout")
    parser.add_argument("--config")
    parser.add_argument("--unit")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--keep-registers", nargs="*", default=[],
                        help="units whose registers all stay in synthesis")
    parser.add_argument("--parameters", nargs="*", default=[])
    parser.add_argument("--settings", nargs="*", default=[], help="extra flow variables")
    parser.add_argument("--sources", nargs="*", default=[], help="testbench sources, one string")
    parser.add_argument("--top", default="tb_top")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cores", type=int, default=4)
    parser.add_argument("--limit", type=int, default=3600)
    args = parser.parse_args()
    step = {"synth": step_synth, "layout": step_layout, "equiv": step_equiv, "gate": step_gate}
    return step[args.step](args)


if __name__ == "__main__":
    sys.exit(main())
