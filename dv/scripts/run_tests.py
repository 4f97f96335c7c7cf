#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the simulation test list in parallel
# ============================================================================
"""Test list runner.

Each line of the test list is

    name  build  filelist  top  seed  [options]  [xfail: reason]

build is a shipped build (rtl/build_<build>.f and the checkers are read
before the test's file list) or '-' for a test whose file list is whole.
Options are random=MODULE (random start state of that module's instances),
timeout=SECONDS, unit=UNIT, extra .sv sources, +plusargs and -D defines.

The simulator command comes from the environment (EBL_SIM and friends, set
by the make include of the tools). A test passes only if the simulator
exits 0 and the log holds the pass line and no failure text.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time

PASS_LINE = re.compile(r"^\s*EBL_TEST_PASS\b", re.MULTILINE)
FAIL_TEXT = re.compile(r"EBL_TEST_FAIL.*|\$error.*")
DEFAULT_TIMEOUT = 300
CHECKER_LIST = "rtl/ebl_hif_chk.f"


# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
class Test:
    def __init__(self, fields, xfail, origin):
        self.name, self.build, self.filelist, self.top, self.seed = fields[:5]
        self.xfail = xfail
        self.origin = origin
        self.random_module = None
        self.timeout = DEFAULT_TIMEOUT
        self.unit = None
        self.extra = []
        for option in fields[5:]:
            key, equals, value = option.partition("=")
            if option.startswith(("+", "-")) or not equals:
                self.extra.append(option)
            elif key not in ("random", "timeout", "unit"):
                raise SystemExit(f"{origin}: unknown option {option}")
            elif key == "random":
                self.random_module = value
            elif key == "timeout":
                self.timeout = int(value)
            else:
                self.unit = value
        if self.unit is None:
            parts = self.filelist.split("/")
            if len(parts) > 3 and parts[:2] == ["dv", "unit"]:
                self.unit = parts[2]


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            body, marked, reason = line.partition("xfail:")
            fields = body.split()
            origin = f"{path}:{number}"
            if len(fields) < 5 or not fields[4].isdigit():
                raise SystemExit(f"{origin}: expected 'name build filelist top seed "
                                 f"[options] [xfail: reason]'")
            if marked and not reason.strip():
                raise SystemExit(f"{origin}: xfail needs a reason")
            tests.append(Test(fields, reason.strip() if marked else None, origin))
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise SystemExit(f"{path}: duplicate test names {' '.join(duplicates)}")
    return tests


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------
def inputs_of(test):
    """Returns the file lists and sources of a test, relative to the root."""
    lists = []
    if test.build != "-":
        lists += [f"rtl/build_{test.build}.f", CHECKER_LIST]
    lists.append(test.filelist)
    sources = [item for item in test.extra if not item.startswith(("+", "-"))]
    return lists, sources


def list_sources(root, path, relative_to_list):
    """Source files named by a file list, following -F and -f."""
    base = os.path.dirname(path) if relative_to_list else root
    words = []
    with open(path) as handle:
        for raw in handle:
            words += re.split(r"//|#", raw, maxsplit=1)[0].split()
    sources = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-F", "-f", "-v") and index + 1 < len(words):
            target = os.path.join(base, words[index + 1])
            if word == "-v":
                sources.append(target)
            elif os.path.isfile(target):
                sources += list_sources(root, target, word == "-F")
            index += 2
            continue
        if not word.startswith(("-", "+")):
            sources.append(os.path.join(base, word))
        index += 1
    return sources


def declares(root, test, module):
    """True if a source of the test declares the module."""
    lists, extra = inputs_of(test)
    files = [os.path.join(root, item) for item in extra]
    for item in lists:
        files += list_sources(root, os.path.join(root, item), True)
    pattern = re.compile(rf"^\s*module\s+{re.escape(module)}\b", re.MULTILINE)
    for path in files:
        if os.path.isfile(path):
            with open(path, errors="replace") as handle:
                if pattern.search(handle.read()):
                    return True
    return False


def command_of(test, build_only=False):
    template = os.environ.get("EBL_SIM")
    if not template:
        raise SystemExit("EBL_SIM is not set: run the tests through make")
    lists, sources = inputs_of(test)
    words = [f"-F {shlex.quote(item)}" for item in lists]
    words += [shlex.quote(item) for item in sources]
    words += [shlex.quote(item) for item in test.extra if item.startswith(("+", "-"))]
    command = template.format(sources=" ".join(words), top=test.top, seed=test.seed)
    if test.random_module:
        command += " " + os.environ["EBL_SIM_RANDOM_STATE"].format(
            seed=test.seed, module=test.random_module)
    if build_only:
        command += " " + os.environ["EBL_SIM_BUILD_ONLY"]
    return command


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------
class Result:
    def __init__(self, test, verdict, detail, seconds, log):
        self.test = test
        self.verdict = verdict
        self.detail = detail
        self.seconds = seconds
        self.log = log

    @property
    def passed(self):
        return self.verdict == "pass"


def run_command(command, root, log, timeout):
    """Runs one command in its own process group; returns (code, timed_out)."""
    with open(log, "w") as handle:
        handle.write(f"# {command}\n")
        handle.flush()
        process = subprocess.Popen(command, shell=True, cwd=root, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True


def first_line(text, *patterns):
    """The whole log line of the first match of the first pattern that matches."""
    for pattern in patterns:
        match = pattern.search(text)
        if match:
            start = text.rfind("\n", 0, match.start()) + 1
            end = text.find("\n", match.start())
            return text[start:end if end >= 0 else len(text)].strip()
    return None


def judge(text, code, error_pattern):
    if code != 0:
        failure = first_line(text, error_pattern, FAIL_TEXT)
        return "fail", f"exit {code}" + (f": {failure}" if failure else "")
    failure = first_line(text, FAIL_TEXT, error_pattern)
    if failure:
        return "fail", failure
    if not PASS_LINE.search(text):
        return "fail", "no EBL_TEST_PASS line"
    return "pass", ""


def run_test(test, root, log_dir):
    log = os.path.join(log_dir, f"{test.name}.log")
    start = time.monotonic()
    lists, sources = inputs_of(test)
    missing = [item for item in lists + sources
               if not os.path.isfile(os.path.join(root, item))]
    if missing:
        with open(log, "w") as handle:
            handle.write(f"missing: {' '.join(missing)}\n")
        return Result(test, "missing", "missing " + " ".join(missing), 0.0, log)

    if test.random_module and not declares(root, test, test.random_module):
        detail = f"random={test.random_module} names no module of the sources"
        with open(log, "w") as handle:
            handle.write(detail + "\n")
        return Result(test, "missing", detail, 0.0, log)

    code, timed_out = run_command(command_of(test), root, log, test.timeout)
    seconds = time.monotonic() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    pattern = re.compile(os.environ.get("EBL_SIM_ERROR_PATTERN", r"(?!x)x"), re.MULTILINE)
    if timed_out:
        with open(log, "a") as handle:
            handle.write(f"\nEBL_RUNNER: wall-clock limit of {test.timeout} s reached\n")
        # A failure that the testbench reported before the limit stands as
        # the test's failure, because a failing test runs on to its end.
        failure = first_line(text, FAIL_TEXT, pattern)
        if failure:
            return Result(test, "fail", f"{failure}; stopped at the {test.timeout} s limit",
                          seconds, log)
        return Result(test, "timeout", f"time-out after {test.timeout} s", seconds, log)
    verdict, detail = judge(text, code, pattern)
    return Result(test, verdict, detail, seconds, log)


def run_all(tests, root, log_dir, jobs):
    os.makedirs(log_dir, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_test, test, root, log_dir) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            yield future.result()


def default_jobs():
    return max(1, min(8, len(os.sched_getaffinity(0))))


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("names", nargs="*", help="run only these tests")
    parser.add_argument("--list", default="dv/tests/tests.txt")
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("EBL_JOBS", 0)) or None)
    parser.add_argument("--unit", help="run only the tests of this unit")
    args = parser.parse_args()

    counts = os.path.join(args.out, "counts")
    os.makedirs(args.out, exist_ok=True)
    if os.path.exists(counts):
        os.remove(counts)
    if not os.path.isfile(args.list):
        print(f"FAIL  no test list {args.list}")
        return finish(counts, 0, 1)
    tests = read_list(args.list)
    if args.names:
        unknown = sorted(set(args.names) - {test.name for test in tests})
        if unknown:
            raise SystemExit(f"unknown tests: {' '.join(unknown)}")
        tests = [test for test in tests if test.name in args.names]
    if args.unit:
        tests = [test for test in tests if test.unit == args.unit]
    if not tests:
        print("FAIL  no test selected")
        return finish(counts, 0, 1)

    passed = failed = 0
    known = []
    jobs = args.jobs or default_jobs()
    for result in run_all(tests, args.root, args.out, jobs):
        test = result.test
        took = f"({result.seconds:.1f} s)"
        if test.xfail and result.passed:
            print(f"XPASS {test.name:<28} {took} known issue passes now: "
                  f"remove its xfail mark ({test.origin})", flush=True)
            passed += 1
        elif test.xfail:
            print(f"KNOWN {test.name:<28} {took} {result.detail}; known issue: "
                  f"{test.xfail}", flush=True)
            known.append(test)
        elif result.passed:
            print(f"PASS  {test.name:<28} {took}", flush=True)
            passed += 1
        else:
            print(f"FAIL  {test.name:<28} {took} {result.detail} ({result.log})", flush=True)
            failed += 1

    if known:
        print(f"Known issues ({len(known)}), not counted:")
        for test in sorted(known, key=lambda item: item.name):
            print(f"  {test.name}: {test.xfail}")
    return finish(counts, passed, failed)


def finish(counts, passed, failed):
    with open(counts, "w") as handle:
        handle.write(f"{passed} {failed}\n")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
