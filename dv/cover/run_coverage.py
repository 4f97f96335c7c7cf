#!/usr/bin/env python3
# ============================================================================
# run_coverage.py : line, branch and cover point coverage
# ============================================================================
"""Runs the test list under Verilator with coverage and reports the figures."""
import argparse
import collections
import concurrent.futures
import contextlib
import errno
import fnmatch
import glob
import heapq
import os
import queue
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import run_tests  # noqa: E402

VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
TARGET = 90.0
ERROR_PATTERN = re.compile(r"^%(Error|Fatal)", re.MULTILINE)
TEST_MODULE = re.compile(r"^module\s+ebl_test\s*;", re.MULTILINE)
TEST_INITIAL = re.compile(r"^  initial begin$", re.MULTILINE)
# Any other process that a test starts at time 0, such as a checking engine
# started apart so that the test's random streams stay as they are.
TEST_OTHER_INITIAL = re.compile(r"^  initial (?!begin$)(.+)$", re.MULTILINE)
# A test's own clocked processes run in every binary that holds the test, so
# each is guarded too. Any other module-level always form stops the build.
TEST_ALWAYS = re.compile(r"^  always (@\([^()]*\))", re.MULTILINE)
TEST_ANY_ALWAYS = re.compile(r"^\s*always(_comb|_ff|_latch)?\b", re.MULTILINE)
BIND_TARGET = re.compile(r"^\s*bind\s+(\w+)", re.MULTILINE)
# The model's evaluation code is compiled at -O1 and its set-up code without
# optimization. A unit testbench runs for a second or two, so all of its
# code is compiled without optimization. Pure functions stay calls instead
# of being inlined at every call site, which halves the C++ of the test
# sequences.
COMPILE_FLAGS = {"OPT_FAST": "-O1", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O1"}
UNIT_COMPILE_FLAGS = {"OPT_FAST": "-O0", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O1"}
VERILATE_FLAGS = ["-fno-inline-funcs-eager"]
COVER_LIST = "dv/cover/files.f"
CONTROL_FILE = "dv/cover/coverage.vlt"


# ----------------------------------------------------------------------------
# Job slots
# ----------------------------------------------------------------------------
# Verilation, C++ compiles and runs take their slots from one pool, which the
# compiles' make reaches through its jobserver, so --jobs bounds the whole
# load. Under make ci the pool is make's own.
@contextlib.contextmanager
def slot(slots):
    token = slots.acquire()
    try:
        yield
    finally:
        slots.release(token)


def timed_call(words, cwd, log, env=None, pass_fds=()):
    """Runs a command into a log; returns (code, wall seconds, CPU seconds)."""
    start = time.monotonic()
    with open(log, "a") as handle:
        handle.write("# " + " ".join(shlex.quote(word) for word in words) + "\n")
        handle.flush()
        process = subprocess.Popen(words, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, pass_fds=pass_fds)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, time.monotonic() - start, usage.ru_utime + usage.ru_stime


# ----------------------------------------------------------------------------
# Binaries
# ----------------------------------------------------------------------------
class Binary:
    def __init__(self, key, top, lists, sources, options):
        self.key = key
        self.top = top
        self.lists = lists
        self.sources = sources
        self.options = options
        self.suite = []
        self.ok = False
        self.seconds = 0.0
        self.verilate = (0.0, 0.0)
        self.compile = (0.0, 0.0)
        self.error = ""


def cover_sources(declared):
    """The cover modules whose bind target the binary contains."""
    chosen = []
    for path in run_tests.list_sources(ROOT, os.path.join(ROOT, COVER_LIST), True):
        with open(path) as handle:
            targets = BIND_TARGET.findall(handle.read())
        if not targets or any(target in declared for target in targets):
            chosen.append(path)
    return chosen


def declared_modules(lists, sources):
    files = list(sources)
    for item in lists:
        files += run_tests.list_sources(ROOT, os.path.join(ROOT, item), True)
    names = set()
    for path in files:
        if os.path.isfile(path):
            with open(path, errors="replace") as handle:
                names.update(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.MULTILINE))
    return names


# Top-level tests of one build share a binary, in which +suite picks the test
# that runs. Every unit testbench line gets a binary of its own.
def plan(tests, out):
    """Groups the tests into binaries; returns binaries and (test, binary, plusargs)."""
    binaries = collections.OrderedDict()
    runs = []
    for test in tests:
        lists, sources = run_tests.inputs_of(test)
        defines = [item for item in test.extra if item.startswith("-")]
        plusargs = [item for item in test.extra if item.startswith("+")]
        if test.build != "-":
            key = f"top_{test.build}"
            if key not in binaries:
                binaries[key] = Binary(key, test.top, lists, [], defines)
            binary = binaries[key]
            for source in sources:
                stem = os.path.splitext(os.path.basename(source))[0]
                if stem not in [name for name, _ in binary.suite]:
                    binary.suite.append((stem, source))
                plusargs = [f"+suite={stem}"] + plusargs
        else:
            key = "unit_" + re.sub(r"[^A-Za-z0-9]+", "_",
                                   "_".join([test.top, test.filelist] + defines)).strip("_")
            if key not in binaries:
                binaries[key] = Binary(key, test.top, lists, sources, defines)
            binary = binaries[key]
        runs.append((test, binary, plusargs))
    return list(binaries.values()), runs


def write_suite(binary, folder):
    """Copies each test of a build under its own module name, behind +suite."""
    os.makedirs(folder, exist_ok=True)
    files = [os.path.join(folder, "ebl_suite_pkg.sv")]
    with open(files[0], "w") as handle:
        handle.write("// generated by dv/cover/run_coverage.py\n"
                     "package ebl_suite_pkg;\n"
                     "  string chosen;\n"
                     "  bit    looked;\n"
                     "  function automatic bit picked(string name);\n"
                     "    if (!looked) begin\n"
                     "      looked = 1'b1;\n"
                     "      if (!$value$plusargs(\"suite=%s\", chosen)) chosen = \"\";\n"
                     "    end\n"
                     "    return chosen != \"\" && chosen == name;\n"
                     "  endfunction\n"
                     "endpackage\n")
    for stem, source in binary.suite:
        with open(os.path.join(ROOT, source)) as handle:
            text = handle.read()
        if len(TEST_MODULE.findall(text)) != 1 or len(TEST_INITIAL.findall(text)) != 1:
            raise RuntimeError(f"{source}: expected one 'module ebl_test;' and one "
                               f"'  initial begin' to place it in the suite")
        if len(TEST_ANY_ALWAYS.findall(text)) != len(TEST_ALWAYS.findall(text)):
            raise RuntimeError(f"{source}: an always process that is not '  always @(...)' "
                               f"cannot be placed in the suite")
        text = TEST_MODULE.sub(f"module ebl_test_{stem};", text)
        text = TEST_ALWAYS.sub(
            lambda match: f"  always {match.group(1)} if (ebl_suite_pkg::picked(\"{stem}\"))", text)
        text = TEST_OTHER_INITIAL.sub(
            lambda match: f"  initial if (ebl_suite_pkg::picked(\"{stem}\")) {match.group(1)}", text)
        text = TEST_INITIAL.sub(f"  initial if (ebl_suite_pkg::picked(\"{stem}\")) begin", text)
        path = os.path.join(folder, f"ebl_test_{stem}.sv")
        with open(path, "w") as handle:
            handle.write(f"// generated by dv/cover/run_coverage.py from {source}\n" + text)
        files.append(path)
    path = os.path.join(folder, "ebl_test.sv")
    with open(path, "w") as handle:
        handle.write("// generated by dv/cover/run_coverage.py\nmodule ebl_test;\n")
        for stem, _ in binary.suite:
            handle.write(f"  ebl_test_{stem} {stem} ();\n")
        handle.write("endmodule\n")
    files.append(path)

    # Each test keeps a C++ class of its own, so that its sequence code can
    # be compiled apart from the model.
    path = os.path.join(folder, "ebl_suite.vlt")
    with open(path, "w") as handle:
        handle.write("`verilator_config\n// generated by dv/cover/run_coverage.py\n")
        for stem, _ in binary.suite:
            handle.write(f"no_inline -module \"ebl_test_{stem}\"\n")
    files.append(path)
    return files


def compile_makefile(binary, obj):
    """A makefile around Verilator's own that builds the test classes at -O0."""
    prefix = f"V{binary.top}"
    tests = sorted(os.path.basename(path)[:-4] + ".o"
                   for path in glob.glob(os.path.join(obj, f"{prefix}_ebl_test_*.cpp"))
                   if "__Slow" not in path)
    path = os.path.join(obj, "ebl_cover.mk")
    with open(path, "w") as handle:
        handle.write(f"# generated by dv/cover/run_coverage.py\ninclude {prefix}.mk\n")
        for name, value in (COMPILE_FLAGS if binary.suite else UNIT_COMPILE_FLAGS).items():
            handle.write(f"{name} := {value}\n")
        if tests:
            # The sequence code of the tests runs once a test step, so it is
            # compiled like the set-up code. It must then use the set-up
            # code's precompiled header, whose flags match.
            handle.write("TEST_OBJS := " + " ".join(tests) + "\n"
                         "$(TEST_OBJS): $(VK_PCH_H).slow.gch\n"
                         "$(TEST_OBJS): private OPT_FAST := $(OPT_SLOW)\n"
                         "$(TEST_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)\n")
    return path


def build(binary, out, slots, reuse=False):
    folder = os.path.join(out, binary.key)
    obj = os.path.join(folder, "obj")
    log = os.path.join(folder, "build.log")
    os.makedirs(folder, exist_ok=True)
    start = time.monotonic()
    if reuse and os.path.isfile(os.path.join(obj, "sim")):
        binary.ok = True
        return binary
    open(log, "w").close()
    try:
        sources = [os.path.join(ROOT, item) for item in binary.sources]
        if binary.suite:
            sources += write_suite(binary, os.path.join(folder, "suite"))
        declared = declared_modules(binary.lists, sources)
        words = [VERILATOR, "--cc", "--exe", "--main", "--timing", "--assert",
                 "--coverage-line", "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                 "--Mdir", obj, "-o", "sim", "--top-module", binary.top] + VERILATE_FLAGS
        words += binary.options + [os.path.join(ROOT, CONTROL_FILE)]
        for item in binary.lists:
            words += ["-F", os.path.join(ROOT, item)]
        words += cover_sources(declared) + sources
        with slot(slots):
            code, wall, cpu = timed_call(words, ROOT, log)
        binary.verilate = (wall, cpu)
        if code == 0:
            makefile = compile_makefile(binary, obj)
            environment = dict(os.environ, MAKEFLAGS=slots.makeflags())
            with slot(slots):
                code, wall, cpu = timed_call(["make", "-f", makefile, "sim"],
                                             obj, log, environment, slots.fds())
            binary.compile = (wall, cpu)
        binary.ok = code == 0 and os.path.isfile(os.path.join(obj, "sim"))
    except (OSError, RuntimeError) as error:
        binary.error = str(error)
        with contextlib.suppress(OSError), open(log, "a") as handle:
            handle.write(f"{error}\n")
        binary.ok = False
    binary.seconds = time.monotonic() - start
    if binary.ok:
        keep_binary_only(obj)
    elif not binary.error:
        binary.error = full_disk_line(log)
    return binary


# Only the linked binary is read after the build, so the generated C++, the
# objects and the precompiled headers go. A failed build keeps them all.
def keep_binary_only(obj):
    for name in os.listdir(obj):
        path = os.path.join(obj, name)
        if name == "sim":
            continue
        if os.path.isdir(path):
            shutil.rmtree(path, ignore_errors=True)
        else:
            os.remove(path)


def full_disk_line(log):
    """The first line of a build log that reports a full disk, if any."""
    with contextlib.suppress(OSError), open(log, errors="replace") as handle:
        for line in handle:
            if "No space left on device" in line:
                return line.strip()
    return ""


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def run(test, binary, plusargs, out, timeout):
    folder = os.path.join(out, binary.key)
    log = os.path.join(out, "logs", f"{test.name}.log")
    data = os.path.join(out, "data", f"{test.name}.dat")
    if not binary.ok:
        return test, "fail", f"binary {binary.key} did not build", 0.0
    command = [os.path.join(folder, "obj", "sim"), f"+verilator+seed+{test.seed}",
               f"+verilator+coverage+file+{data}"] + plusargs
    timeout = timeout or test.timeout
    start = time.monotonic()
    code, timed_out = run_tests.run_command(" ".join(shlex.quote(word) for word in command),
                                            ROOT, log, timeout)
    seconds = time.monotonic() - start
    if timed_out:
        return test, "fail", f"time-out after {timeout} s", seconds
    with open(log, errors="replace") as handle:
        text = handle.read()
    verdict, detail = run_tests.judge(text, code, ERROR_PATTERN)
    if verdict == "pass" and not os.path.isfile(data):
        verdict, detail = "fail", "no coverage data written"
    return test, verdict, detail, seconds


# ----------------------------------------------------------------------------
# Coverage database
# ----------------------------------------------------------------------------
def read_points(path):
    """Yields (fields, count) for every point of a coverage file."""
    with open(path, errors="replace") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            body, _, count = raw.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                name, _, value = item.partition("\x02")
                if name:
                    fields[name] = value
            yield fields, int(count)


def spanned_lines(text, first):
    """The line numbers of a point's S field, such as 12,14-16."""
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """file pattern, first line, last line, reason."""
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].rstrip()
            if not line.strip():
                continue
            words = line.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", words[1]) if len(words) == 3 else None
            if not match:
                raise SystemExit(f"{path}:{number}: expected 'FILE LINES REASON'")
            first = int(match.group(1))
            rules.append((words[0], first, int(match.group(2) or first), words[2].strip(),
                          f"{path}:{number}"))
    return rules


def rule_holds(rule):
    """An unreachable default must still start on a default arm after edits."""
    if not rule[3].startswith("unreachable default"):
        return True
    paths = glob.glob(os.path.join(ROOT, rule[0]))
    if len(paths) != 1:
        return False
    with open(paths[0]) as handle:
        lines = handle.read().splitlines()
    return rule[1] <= len(lines) and re.match(r"\s*default\b", lines[rule[1] - 1]) is not None


def read_points_list(path):
    """(bin, description) for every cover point of the test plan."""
    points = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].strip()
            if line:
                name, _, text = line.partition(" ")
                points.append((name, text.strip()))
    return points


def excluded(rules, path, line):
    for rule in rules:
        if fnmatch.fnmatch(path, rule[0]) and rule[1] <= line <= rule[2]:
            return rule
    return None


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def measure(merged, rules):
    """Line and branch figures of the RTL, per unit, and the cover bins."""
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    used_rules = set()
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        if kind == "covergroup":
            bins[fields.get("h", "?")] += count
            continue
        path = os.path.relpath(os.path.normpath(os.path.join(ROOT, fields.get("f", ""))), ROOT)
        if not path.startswith("rtl/") or path.endswith("_chk.sv"):
            continue
        if kind == "line":
            for line in spanned_lines(fields.get("S"), fields.get("l")):
                rule = excluded(rules, path, line)
                if rule:
                    used_rules.add(rule)
                    continue
                lines[(path, line)] += count
        elif kind == "branch":
            line = int(fields.get("l", "0"))
            rule = excluded(rules, path, line)
            if rule:
                used_rules.add(rule)
                continue
            branches[(path, line, fields.get("n", ""), fields.get("o", ""))] += count
    return lines, branches, bins, used_rules


def figure(points, select=lambda key: True):
    keys = [key for key in points if select(key)]
    hit = sum(1 for key in keys if points[key] > 0)
    return hit, len(keys)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def read_known(path):
    """Known issues of coverage: a test, a cover bin, line or branch, to its reason."""
    known = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                line = raw.split("#", 1)[0].strip()
                if not line:
                    continue
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    raise SystemExit(f"{path}:{number}: {name} needs a reason")
                known[name] = reason.strip()
    return known


def check(out, name, passed, text):
    with open(os.path.join(out, f"{name}.result"), "w") as handle:
        handle.write("pass\n" if passed else "fail\n")
    print(f"{'PASS' if passed else 'FAIL'}  {text}", flush=True)


def excuse(known, name, passed, text):
    """Prints a known issue's line; returns True when its miss is excused."""
    reason = known.get(name)
    if reason and not passed:
        print(f"KNOWN {text}; known issue: {reason}", flush=True)
        return True
    if reason:
        print(f"XPASS {text}; known issue passes now: remove {name} from the known list",
              flush=True)
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", default="dv/tests/tests.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=0,
                        help="wall-clock limit of a run in seconds; by default the test's own")
    parser.add_argument("--exclusions", default="dv/cover/exclusions.txt")
    parser.add_argument("--points", default="dv/cover/points.txt")
    parser.add_argument("--known", default="dv/cover/known.txt")
    parser.add_argument("--reuse", action="store_true",
                        help="keep the binaries and the coverage of other tests from an "
                             "earlier run, for reruns by hand")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    os.chdir(ROOT)
    out = os.path.abspath(args.out)
    try:
        return cover(args, out)
    except OSError as error:
        if error.errno != errno.ENOSPC:
            raise
        print(run_tests.no_space(args.out, error, "coverage runs"), flush=True)
        with contextlib.suppress(OSError):
            check(out, "disk", False, "coverage stopped on a full disk")
        return finish(out, stopped=True)


def cover(args, out):
    for folder in ("logs", "data"):
        os.makedirs(os.path.join(out, folder), exist_ok=True)
    for name in os.listdir(out):
        if name.endswith(".result") or name == "counts":
            os.remove(os.path.join(out, name))
    listed = run_tests.read_list(args.list)
    tests = [test for test in listed if not args.names or test.name in args.names]
    for name in os.listdir(os.path.join(out, "data")):
        if not args.reuse or name in [f"{test.name}.dat" for test in tests]:
            os.remove(os.path.join(out, "data", name))
    binaries, runs = plan(tests, out)
    rules = read_exclusions(args.exclusions)
    moved = [rule[4] for rule in rules if not rule_holds(rule)]
    if moved:
        check(out, "exclusions", False, f"exclusions whose lines no longer hold what their "
                                        f"reason names: {' '.join(moved)}")
    started = time.monotonic()

    # The default build goes first, as it takes longest and most tests use
    # it, then the other top-level builds. Few builds are under way at once,
    # each compiling on every free slot, so that the first binaries and
    # their runs are not held back by the later builds. Two builds keep the
    # slots busy while one of them verilates or links. The runs of a binary
    # start as soon as it is built.
    binaries.sort(key=lambda item: (item.key != "top_default", not item.suite, item.key))
    slots = run_tests.Slots(args.jobs)
    times = run_tests.read_times()
    events = queue.Queue()
    ready = []
    ready_lock = threading.Condition()
    results = []

    def run_in_slot(item, token):
        try:
            events.put(("run", run(*item)))
        except BaseException as error:
            events.put(("error", error))
        finally:
            slots.release(token)

    # Each token starts the longest run that is ready once it is taken, so a
    # run that became ready meanwhile can go ahead of the older ones.
    def start_runs():
        for _ in runs:
            with ready_lock:
                while not ready:
                    ready_lock.wait()
            token = slots.acquire()
            with ready_lock:
                item = heapq.heappop(ready)[2]
            threading.Thread(target=run_in_slot, args=(item, token), daemon=True).start()

    def built(future):
        try:
            events.put(("built", future.result()))
        except BaseException as error:
            events.put(("error", error))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(2, args.jobs // 2)) as builder:
        for item in binaries:
            builder.submit(build, item, out, slots, args.reuse).add_done_callback(built)
        threading.Thread(target=start_runs, daemon=True).start()
        for _ in range(len(binaries) + len(runs)):
            kind, value = events.get()
            if kind == "error":
                raise value
            if kind == "built":
                binary = value
                state = "built" if binary.ok else "FAILED"
                print(f"      {binary.key:<28} {state} in {binary.seconds:5.0f} s: verilated "
                      f"{binary.verilate[0]:4.0f} s ({binary.verilate[1]:4.0f} s CPU), "
                      f"compiled {binary.compile[0]:5.0f} s ({binary.compile[1]:5.0f} s CPU)"
                      + (f"; {binary.error}" if binary.error else ""), flush=True)
                with ready_lock:
                    for order, (test, owner, plusargs) in enumerate(runs):
                        if owner is binary:
                            heapq.heappush(ready, (-times.get(test.name, float("inf")), order,
                                                   (test, binary, plusargs, out, args.timeout)))
                    ready_lock.notify()
                continue
            test, verdict, detail, seconds = value
            results.append((test, verdict, detail))
            mark = "ran " if verdict == "pass" else "stop"
            print(f"      {mark} {test.name:<30} ({seconds:.0f} s) {detail}", flush=True)

    failed_builds = [item.key for item in binaries if not item.ok]
    check(out, "build", not failed_builds,
          f"coverage builds: {len(binaries) - len(failed_builds)} of {len(binaries)}"
          + (f" (failed: {' '.join(failed_builds)}, see {args.out}/KEY/build.log)"
             if failed_builds else ""))
    # A stopped run is excused only by the xfail mark of the test list or
    # by the known list of coverage, each with its reason.
    known = read_known(args.known)
    points = read_points_list(args.points)
    stale = sorted(set(known) - {test.name for test in listed} - {name for name, _ in points}
                   - {"line", "branch"})
    if stale:
        check(out, "known", False, f"known list names no test, bin or figure: {' '.join(stale)}")
    broken = []
    for test, verdict, detail in sorted(results, key=lambda item: item[0].name):
        passed = verdict == "pass"
        if test.xfail and not passed:
            print(f"KNOWN run {test.name}: {detail}; known issue: {test.xfail}", flush=True)
        elif not excuse(known, test.name, passed, f"run {test.name}: {detail}") and not passed:
            broken.append(test.name)
    check(out, "runs", not broken,
          f"coverage runs: {len(results) - len(broken)} of {len(results)} reached their end "
          f"or are known issues" + (f" (failed: {' '.join(broken)})" if broken else ""))

    # merge
    data = [os.path.join(out, "data", f"{test.name}.dat") for test in listed]
    data = [path for path in data if os.path.isfile(path)]
    merged = os.path.join(out, "merged.dat")
    code = 1
    if data:
        with open(os.path.join(out, "merge.log"), "w") as handle:
            code = subprocess.call([VERILATOR_COVERAGE, "--write", merged] + data,
                                   stdout=handle, stderr=subprocess.STDOUT)
            if code == 0:
                code = subprocess.call([VERILATOR_COVERAGE, "--write-info",
                                        os.path.join(out, "merged.info"), merged],
                                       stdout=handle, stderr=subprocess.STDOUT)
    if code != 0 or not os.path.isfile(merged):
        check(out, "merge", False, f"coverage merge of {len(data)} runs ({args.out}/merge.log)")
        return finish(out)
    lines, branches, bins, used_rules = measure(merged, rules)

    # figures
    build_cpu = sum(item.verilate[1] + item.compile[1] for item in binaries)
    report = [f"Merged from the runs of {len(data)} of the {len(listed)} tests in the list, "
              f"{len(binaries)} binaries built in {build_cpu:.0f} CPU seconds, "
              f"{time.monotonic() - started:.0f} s in all on {args.jobs} job slots.", "",
              f"{'Unit':<12} {'Lines':>16} {'Branches':>16}"]
    for unit in sorted({unit_of(key[0]) for key in list(lines) + list(branches)}):
        line_hit, line_all = figure(lines, lambda key: unit_of(key[0]) == unit)
        branch_hit, branch_all = figure(branches, lambda key: unit_of(key[0]) == unit)
        report.append(f"{unit:<12} {line_hit:>6}/{line_all:<6} {percent(line_hit, line_all):5.1f}%"
                      f" {branch_hit:>6}/{branch_all:<6} "
                      f"{percent(branch_hit, branch_all):5.1f}%")
    line_hit, line_all = figure(lines)
    branch_hit, branch_all = figure(branches)
    report.append(f"{'all':<12} {line_hit:>6}/{line_all:<6} {percent(line_hit, line_all):5.1f}%"
                  f" {branch_hit:>6}/{branch_all:<6} {percent(branch_hit, branch_all):5.1f}%")
    report += ["", "Exclusions:"]
    for rule in sorted(rules, key=lambda item: (item[0], item[1])):
        used = "" if rule in used_rules else "  (matches no point)"
        report.append(f"  {rule[0]}:{rule[1]}-{rule[2]} {rule[3]}{used}")
    report += ["", "Cover points of the test plan:"]
    for name, text in points:
        count = f"{bins[name]:>9}" if name in bins else "   absent"
        report.append(f"  {count}  {name:<46} {text}")
    others = sorted(name for name in bins if name not in dict(points))
    if others:
        report += ["", "Other cover bins:"]
        report += [f"  {bins[name]:>9}  {name}" for name in others]
    report += ["", "Missed RTL lines:"]
    report += [f"  {path}:{line}" for path, line in sorted(lines) if lines[(path, line)] == 0]
    report += ["", "Missed RTL branches:"]
    report += [f"  {key[0]}:{key[1]} col {key[2]} {key[3]}"
               for key in sorted(branches) if branches[key] == 0]
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report[:report.index("Missed RTL lines:")]))

    line_pct = percent(line_hit, line_all)
    branch_pct = percent(branch_hit, branch_all)
    for name, plural, hit, total, pct in (("line", "lines", line_hit, line_all, line_pct),
                                          ("branch", "branches", branch_hit, branch_all,
                                           branch_pct)):
        passed = total > 0 and pct >= TARGET
        text = f"{name} coverage {pct:.1f}% ({hit} of {total} RTL {plural}), " \
               f"target {TARGET:.0f}%"
        if not excuse(known, name, passed, text):
            check(out, name, passed, text)
    missed = []
    for name, _ in points:
        passed = bins.get(name, 0) > 0
        text = f"cover point {name} " + ("not in the testbench" if name not in bins
                                         else f"hit {bins[name]} times")
        if not excuse(known, name, passed, text) and not passed:
            missed.append(name)
    check(out, "cover_points", bool(points) and not missed,
          f"cover points: {len(points) - len(missed)} of {len(points)} hit or known issues"
          + (f"; missed: {' '.join(missed)}" if missed else ""))
    return finish(out)


def finish(out, stopped=False):
    results = [name for name in os.listdir(out) if name.endswith(".result")]
    passed = sum(1 for name in results
                 if open(os.path.join(out, name)).read().strip() == "pass")
    failed = len(results) - passed if results and not stopped else max(1, len(results) - passed)
    try:
        with open(os.path.join(out, "counts"), "w") as handle:
            handle.write(f"{passed} {failed}\n")
    except OSError as error:
        print(f"FAIL  counts not written: {error}")
        failed = max(failed, 1)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
