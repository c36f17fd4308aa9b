#!/usr/bin/env python3
# Line and branch coverage under Verilator

import argparse
import collections
import glob
import heapq
import itertools
import json
import os
import queue
import re
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_cocotb import cocotb_setting, expand_file_list, judge, known_failures  # noqa: E402

LINT_WAIVERS = os.path.join(ROOT, "dv", "coverage.vlt")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
TEST_PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
TIMINGS = os.path.join(ROOT, "dv", "coverage_timings.txt")
SHIPPED_LIST = os.path.join(ROOT, "rtl", "atc_top.f")
BUILD_FLAGS = ["--timing", "--assert", "--coverage-line", "--coverage-user"]
# Compile the unit testbenches without optimization, except the trie's, and the top level with
# it. Most unit runs take seconds while the C++ build of the free map's took 20 minutes at the
# default -Os. The trie's run had not ended after 14 minutes at -O0 and took under 3 minutes
# of CPU time at -O1, so it gets -O1.
# The top is built once for about a hundred long runs.
UNIT_OPTIMIZATION = {"trie": "-O1"}
# Unit testbenches built and run in parts that run at once, each part a build of its own with
# the top-level parameters given. Together the parts build the whole testbench, which
# check_parts() confirms from the names that each part's log says it left out. Each of the free
# map's five test environments is a part of its own, since its C++ build takes longer than its run.
FREE_ENVS = {"free4096": "FULL_ENV", "free16": "SMALL_ENV", "free16slow": "SLOW_ENV", "wide4096": "WIDE_ENV",
             "wide16": "WIDE_SMALL_ENV"}
UNIT_PARTS = {
    "free": {name: [f"-G{other}={int(other == parameter)}" for other in FREE_ENVS.values()]
             for name, parameter in FREE_ENVS.items()},
}
LEFT_OUT = re.compile(r"^(\S+): left out of this run$", re.M)
TOP_MAKEFLAGS = ["-MAKEFLAGS", "OPT_FAST=-O2 OPT_GLOBAL=-O2"]
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
KINDS = ARMS | {"block"}

HEADER = """\
Line and branch coverage of the shipped RTL under {version}

Sources of the data: each unit testbench in dv/unit is built with verilator --binary {flags}
and run once with +verilator+seed+{seed}. The free map's testbench is built and run in five
parts, each with top-level parameters that leave out all but one of its five test
environments. Together they run all five, as one run of make unit-free does, and the report
fails if an environment ran in no part.
Each top-level cocotb test in dv/tests runs in its own
simulation of one build of atc_tb with the same flags and cocotb's Verilator main, in which only
the signals of atc_tb are public. The tests listed in dv/tests/known_failures.txt are not run,
nor are the tests and unit testbenches that dv/coverage_exclusions.txt lists as run only on the
simulator (each with its reason, and each still run by make test).
Only runs that passed (exit status 0 and a PASS line, or every cocotb test passed and exit
status 0) are merged, with verilator_coverage --write. A module whose name ends in _random_init
runs with +verilator+rand+reset+2, which randomizes every variable at time zero. The C++ of
the unit testbenches is compiled at -O0 (the trie's at -O1) and that of atc_tb at -O2, to
shorten the builds and runs.

Measured files: the files of rtl/atc_top.f. The checkers in rtl/check, the SRAM macro models
and the testbench are compiled but not measured.

Points. --coverage-line places one counter on every straight-line block and on every arm of a
decision. Each point names its file, line, column, kind and the source lines it executes.
Counts of one point are summed over all instances and runs.

Line coverage: a line is listed when a point names it, and covered when such a point has a
non-zero count. Branch coverage: covered arms / arms, where an arm is a distinct (file, line,
column, kind) point of kind if, else, elsif, case, cond_then or cond_else. An if without else
still has a point for its else arm. A case statement without a default item has no point for a
value that matches no item, so that path is not counted.

Exclusions: dv/coverage_exclusions.txt names source lines by their text, alone or with the block
that they open. Every point that starts on such a line, and the line itself, leaves the figures.
Cover points listed there may stay at 0.

Cover points: every cover property and covergroup bin of the checkers and the testbench is counted
over the same runs. A point at 0 fails the run unless it is excluded, and so does a name in the
cover point table of the test plan that matches no point.

Thresholds: {line_threshold}% of lines and {branch_threshold}% of branch arms, over the measured
files after exclusions.
"""


TIMINGS_HEADER = """\
# CPU seconds (user and system, with the processes that each waited for) that each coverage build
# and run took when make coverage-timings last ran them
# Generated by dv/coverage.py --save-timings. make coverage starts the longest work first from
# these times, and a build or run missing here ahead of all others.
"""


def log(message):
    print(message, flush=True)


# CPU seconds of the job that runs in each worker thread
JOB_CPU = threading.local()


def execute(command, log_path, timeout, cwd=ROOT, env=None):
    """Run a command into a log file; return its exit status (None on a time-out). The CPU time
    of the command and of the processes that it waited for is added to the calling job's."""
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT)
        expired = threading.Event()

        def stop():
            expired.set()
            process.kill()

        timer = threading.Timer(timeout, stop)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        JOB_CPU.seconds = getattr(JOB_CPU, "seconds", 0.0) + usage.ru_utime + usage.ru_stime
        return None if expired.is_set() else process.returncode


def failure(what, status, path, timeout):
    """Describe a failed build or run with the end of its log."""
    reason = f"ran past {timeout} s" if status is None else f"exit status {status}"
    return f"{what} failed, {reason}\n" + tail(path)


def tail(path, count=30):
    with open(path, errors="replace") as handle:
        return "".join(handle.readlines()[-count:])


def read_files(build_dir):
    """RTL files that Verilator read for one build, from its dependency record."""
    names = set()
    for path in glob.glob(os.path.join(build_dir, "*__verFiles.dat")):
        for line in open(path):
            if line.startswith("S "):
                name = os.path.relpath(os.path.join(ROOT, line.rsplit('"', 2)[-2]), ROOT)
                if name.startswith("rtl" + os.sep):
                    names.add(name)
    return names


def read_timings(path):
    """Seconds of each build and run from a timings file, or nothing where there is no file."""
    timings = {}
    if not os.path.exists(path):
        return timings
    for number, raw in enumerate(open(path), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        name, _, seconds = raw.strip().rpartition(" ")
        if not re.fullmatch(r"\d+(\.\d+)?", seconds) or not name:
            sys.exit(f"FAIL: unparsed line {number} of {path}: {raw.strip()}")
        timings[name] = float(seconds)
    return timings


def write_timings(path, timings, header=""):
    with open(path, "w") as handle:
        handle.write(header)
        handle.writelines(f"{name} {seconds:.0f}\n" for name, seconds in sorted(timings.items()))


def every_run():
    """Names of every build and run that a full coverage call makes."""
    names = {"top build"}
    simulator_only = excluded_units(EXCLUSIONS)
    for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tb.f")):
        unit = os.path.basename(os.path.dirname(path))
        if unit in simulator_only:
            continue
        if unit in UNIT_PARTS:
            names.update(f"unit {unit} {part}" for part in UNIT_PARTS[unit])
        else:
            names.add(f"unit {unit}")
    skipped = excluded_runs(EXCLUSIONS)
    for path in glob.glob(os.path.join(ROOT, "dv", "tests", "test_*.py")):
        module = os.path.splitext(os.path.basename(path))[0]
        expected = known_failures(module)
        names.update(f"top {module}.{test}" for test in module_tests(module)
                     if test not in expected and f"{module}.{test}" not in skipped)
    return names


def run_unit(unit, part, parameters, out, args):
    """Build and run one unit testbench, or one part of it; return (name, error or None, data
    file, files read)."""
    name = f"unit {unit} {part}" if part else f"unit {unit}"
    build = os.path.join(out, "unit", unit, part) if part else os.path.join(out, "unit", unit)
    os.makedirs(build, exist_ok=True)
    data = os.path.join(build, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)

    # Build the testbench
    log(f"build {name}")
    level = UNIT_OPTIMIZATION.get(unit, "-O0")
    makeflags = ["-MAKEFLAGS", f"OPT_FAST={level} OPT_SLOW=-O0 OPT_GLOBAL={level}"]
    command = ["verilator", "--binary", *BUILD_FLAGS, *makeflags, *parameters, LINT_WAIVERS, "-f",
               f"dv/unit/{unit}/tb.f", "--top-module", f"tb_atc_{unit}", "--Mdir", build, "-o", "sim", "-j",
               str(args.build_jobs)]
    status = execute(command, os.path.join(build, "build.log"), args.timeout)
    if status != 0:
        return name, failure("build", status, os.path.join(build, "build.log"), args.timeout), None, set()

    # Run it and judge it as make test does
    log(f"run {name}")
    sim_log = os.path.join(build, "sim.log")
    command = [os.path.join(build, "sim"), f"+verilator+seed+{args.seed}", f"+verilator+coverage+file+{data}"]
    status = execute(command, sim_log, args.timeout)
    if status != 0:
        return name, failure("run", status, sim_log, args.timeout), None, read_files(build)
    if not re.search(r"^PASS: ", open(sim_log, errors="replace").read(), re.M):
        return name, "no PASS line\n" + tail(sim_log), None, read_files(build)
    if not os.path.exists(data):
        return name, "passed but wrote no coverage data", None, set()
    return name, None, data, read_files(build)


def check_parts(unit, out):
    """Problems with the parts of a split unit testbench: an environment that every part left out."""
    left_out = None
    for part in UNIT_PARTS[unit]:
        path = os.path.join(out, "unit", unit, part, "sim.log")
        if not os.path.exists(path):
            return [f"unit {unit}: no log of part {part}"]
        names = set(LEFT_OUT.findall(open(path, errors="replace").read()))
        left_out = names if left_out is None else left_out & names
    return [f"unit {unit}: {name} ran in none of the parts {' '.join(UNIT_PARTS[unit])}"
            for name in sorted(left_out or ())]


def build_top(out, args):
    """Build atc_tb with cocotb's Verilator main; return an error or None."""
    import cocotb_tools.config

    build = os.path.join(out, "top", "build")
    libs = str(cocotb_tools.config.libs_dir)
    main = str(cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp")
    command = ["verilator", "--cc", "--exe", "--build", "-j", str(args.build_jobs), "--vpi", *BUILD_FLAGS, *TOP_MAKEFLAGS,
               "--Mdir", build, "--top-module", "atc_tb", "--prefix", "Vtop", "-o", "atc_tb",
               "--timescale", "1ns/1ps", "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
               LINT_WAIVERS, main, *expand_file_list(os.path.join(ROOT, "dv", "tb", "atc_tb.f"))]
    log_path = os.path.join(out, "top", "build.log")
    os.makedirs(build, exist_ok=True)
    status = execute(command, log_path, args.timeout)
    if status != 0:
        return failure("build", status, log_path, args.timeout)
    return None


def module_tests(module):
    """Names of the cocotb tests of a module, in file order."""
    text = open(os.path.join(ROOT, "dv", "tests", f"{module}.py")).read()
    return re.findall(r"^@cocotb\.test\([^)]*\)\s*\n(?:@.*\n)*async def (\w+)", text, re.M)


def run_top(module, test, out, args):
    """Run one cocotb test on the Verilator build; return (name, error or None, data file, files read)."""
    name = f"top {module}.{test}"
    build = os.path.join(out, "top", "build")
    work = os.path.join(out, "top", module, test)
    os.makedirs(work, exist_ok=True)
    data = os.path.join(work, "coverage.dat")
    results = os.path.join(work, "results.xml")
    for path in (data, results):
        if os.path.exists(path):
            os.remove(path)

    # Set up cocotb as dv/run_cocotb.py does, for this test alone
    env = dict(os.environ)
    env["COCOTB_TEST_MODULES"] = module
    env["COCOTB_TEST_FILTER"] = f"\\.{test}$"
    env["COCOTB_TOPLEVEL"] = "atc_tb"
    env["COCOTB_RESULTS_FILE"] = results
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["PYGPI_PYTHON_BIN"] = sys.executable
    env["GPI_USERS"] = cocotb_setting("--libpython") + ";" + cocotb_setting("--pygpi-entry-point")
    env["PYTHONPATH"] = os.pathsep.join([os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")])

    # Randomize every variable at time zero for the random-state modules
    log(f"run {name}")
    command = [os.path.join(build, "atc_tb"), f"+verilator+seed+{args.seed}", f"+verilator+coverage+file+{data}"]
    if module.endswith("_random_init"):
        command.append("+verilator+rand+reset+2")
    status = execute(command, os.path.join(work, "sim.log"), args.timeout, cwd=work, env=env)
    if status is None or not os.path.exists(results):
        return name, failure("run", status, os.path.join(work, "sim.log"), args.timeout), None, read_files(build)
    passed, failed, failures = judge(results)
    if failed or status != 0 or passed != 1:
        detail = f"{passed} passed, {failed} failed, status {status}: {' '.join(failures)}"
        return name, detail + "\n" + tail(os.path.join(work, "sim.log")), None, read_files(build)
    if not os.path.exists(data):
        return name, "passed but wrote no coverage data", None, set()
    return name, None, data, read_files(build)


class JobServer:
    """Job slots of the calling make, taken while its other targets leave them free."""

    def __init__(self):
        self.fd = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return
        try:
            self.fd = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
        except OSError as error:
            log(f"make's job slots not used, {match.group(1)}: {error}")

    def take(self):
        """Return one free slot's token, or None when make has none free."""
        if self.fd is None:
            return None
        try:
            return os.read(self.fd, 1) or None
        except BlockingIOError:
            return None

    def give(self, token):
        os.write(self.fd, token)


def run_jobs(units, modules, out, args, timings, started):
    """Run the builds and runs, the longest first, on args.jobs workers of their own and on
    make's free job slots up to args.max_jobs; return their results."""
    waiting = []
    results = []
    finished = queue.Queue()
    order = itertools.count()
    slots = JobServer()
    tokens = []
    running = 0
    cpu_total = [0.0]
    if slots.fd is None and args.max_jobs > args.jobs:
        log(f"no job slots of make to take, so {args.jobs} jobs at most")

    # Take a build or run without an earlier time ahead of the others, since it may be long
    guess = max(timings.values(), default=0.0)

    def add(first, name, function, *arguments):
        if name not in timings:
            log(f"{name}: no earlier time, taken as {guess:.0f} s")
        expected = timings.get(name, guess)
        heapq.heappush(waiting, (0 if first else 1, -expected, next(order), name, function, arguments))

    def add_top_runs():
        # Among tests without an earlier time, start the modules with fewest tests first, since
        # their tests run longest
        for module in sorted(modules, key=lambda module: len(module_tests(module))):
            tests = module_tests(module)
            expected = known_failures(module)
            skipped = excluded_runs(EXCLUSIONS)
            if not tests:
                results.append((f"top {module}", "no cocotb test found in the module", None, set()))
            for test in tests:
                if test in expected:
                    log(f"top {module}.{test}: listed as a known failure, not run")
                elif f"{module}.{test}" in skipped:
                    log(f"top {module}.{test}: not run here: {skipped[f'{module}.{test}']}")
                else:
                    add(False, f"top {module}.{test}", run_top, module, test, out, args)

    def work(name, function, arguments):
        began = time.time()
        JOB_CPU.seconds = 0.0
        try:
            result = function(*arguments)
        except Exception as error:  # a crash fails that build or run, never the whole pool
            result = f"crashed: {error!r}" if name == "top build" else (name, f"crashed: {error!r}", None, set())
        finished.put((name, time.time() - began, JOB_CPU.seconds, result))

    # Build the top level first, since every top-level run waits for it
    if modules:
        log("build top atc_tb")
        add(True, "top build", build_top, out, args)
    simulator_only = excluded_units(EXCLUSIONS)
    for unit in units:
        if unit in simulator_only:
            log(f"unit {unit}: not run here: {simulator_only[unit]}")
            continue
        for part, parameters in UNIT_PARTS.get(unit, {None: []}).items():
            add(False, f"unit {unit} {part}" if part else f"unit {unit}", run_unit, unit, part, parameters, out,
                args)

    try:
        while waiting or running:
            # Start work on the own workers, then on slots that make leaves free
            while waiting:
                if running >= args.jobs + len(tokens):
                    token = slots.take() if args.jobs + len(tokens) < args.max_jobs else None
                    if token is None:
                        break
                    tokens.append(token)
                    log(f"took a job slot of make, {args.jobs + len(tokens)} jobs at {time.time() - started:.0f} s")
                _, _, _, name, function, arguments = heapq.heappop(waiting)
                threading.Thread(target=work, args=(name, function, arguments), daemon=True).start()
                running += 1

            # Hand back the slots that no job needs
            while tokens and running < args.jobs + len(tokens) and not waiting:
                slots.give(tokens.pop())
                log(f"gave back a job slot of make, {args.jobs + len(tokens)} jobs at {time.time() - started:.0f} s")

            # Wait for a job to end, and look for free slots again meanwhile
            try:
                name, seconds, cpu_seconds, result = finished.get(timeout=10 if waiting else None)
            except queue.Empty:
                continue
            running -= 1
            timings[name] = cpu_seconds
            cpu_total[0] += cpu_seconds
            spent = f"{seconds:.0f} s, {cpu_seconds:.0f} s of CPU time"
            if name == "top build":
                if result:
                    results.extend((f"top {module}", "not run, " + result, None, set()) for module in modules)
                    log(f"top build: FAIL at {time.time() - started:.0f} s ({spent})")
                else:
                    log(f"top atc_tb built at {time.time() - started:.0f} s ({spent})")
                    add_top_runs()
            else:
                results.append(result)
                state = "FAIL, " + result[1].splitlines()[0] if result[1] else "pass"
                log(f"{result[0]}: {state} at {time.time() - started:.0f} s ({spent})")
    finally:
        for token in tokens:
            slots.give(token)
    return results, cpu_total[0]


def relative(path):
    return os.path.relpath(os.path.join(ROOT, path), ROOT)


def source_lines(text):
    """Expand a point's S field (for example 12,14-16) into line numbers."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def parse_data(path):
    """Read the merged data: code points by (file, line, column, kind) and cover points by name."""
    code = collections.Counter()
    spans = collections.defaultdict(set)
    covers = collections.Counter()
    where = {}
    for number, raw in enumerate(open(path), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)\n?", raw)
        if not match:
            sys.exit(f"FAIL: unparsed line {number} of {path}")
        fields = dict(re.findall("\x01([^\x02]*)\x02([^\x01]*)", match.group(1)))
        count = int(match.group(2))
        kind = fields.get("t")
        if "f" not in fields or "l" not in fields:
            sys.exit(f"FAIL: coverage point without file or line on line {number} of {path}: {fields}")
        name = relative(fields["f"])
        if kind in ("line", "branch"):
            if fields.get("o") not in KINDS:
                sys.exit(f"FAIL: unexpected coverage point on line {number} of {path}: {fields}")
            key = (name, int(fields["l"]), int(fields.get("n", 0)), fields["o"])
            code[key] += count
            spans[key] = source_lines(fields.get("S", "")) | {int(fields["l"])}
        elif kind in ("user", "covergroup"):
            module = os.path.splitext(os.path.basename(name))[0]
            label = fields.get("o") if kind == "user" else fields.get("h")
            if not label:
                sys.exit(f"FAIL: cover point without a name on line {number} of {path}: {fields}")
            point = f"{module}.{label}"
            covers[point] += count
            where[point] = f"{name}:{fields['l']}"
        else:
            sys.exit(f"FAIL: unexpected coverage type on line {number} of {path}: {fields}")
    return code, spans, covers, where


def excluded_runs(path, kind="run"):
    """Top-level tests (or with kind unit, unit testbenches) that the exclusion list keeps out of
    the coverage runs, with reasons."""
    runs = {}
    for raw in open(path):
        fields = [field.strip() for field in raw.split("|")]
        if fields[0] == kind and len(fields) == 3 and all(fields):
            runs[fields[1]] = fields[2]
    return runs


def excluded_units(path):
    return excluded_runs(path, "unit")


def read_exclusions(path):
    """Read the exclusion list: (file, text, reason) for code and (name, reason) for cover points."""
    code, points, errors = [], {}, []
    for number, raw in enumerate(open(path), 1):
        line = raw.rstrip("\n")
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if fields[0] in ("code", "block") and len(fields) == 4 and all(fields):
            code.append((fields[0], fields[1], fields[2], fields[3], number))
        elif fields[0] == "point" and len(fields) == 3 and all(fields):
            points[fields[1]] = fields[2]
        elif fields[0] in ("run", "unit") and len(fields) == 3 and all(fields):
            continue
        else:
            errors.append(f"line {number} of {os.path.relpath(path, ROOT)} is not 'code | file | text | reason', "
                          "'block | file | text | reason', 'point | name | reason', 'run | module.test | reason' "
                          "or 'unit | name | reason'")
    return code, points, errors


def match_exclusions(entries):
    """Find the lines each code exclusion names; return {(file, line): reason} and errors."""
    lines, errors = {}, []
    for kind, name, text, reason, number in entries:
        path = os.path.join(ROOT, name)
        if not os.path.exists(path):
            errors.append(f"exclusion on line {number}: no file {name}")
            continue
        source = open(path, errors="replace").read().split("\n")
        found = [index for index, line in enumerate(source, 1) if text in line]
        if not found:
            errors.append(f"exclusion on line {number}: no line of {name} contains '{text}'")
        for index in found:
            last = index
            if kind == "block":
                # A block ends at the next line of the same indent that starts with end
                indent = len(source[index - 1]) - len(source[index - 1].lstrip())
                ends = [later for later in range(index + 1, len(source) + 1)
                        if source[later - 1].strip().startswith("end")
                        and len(source[later - 1]) - len(source[later - 1].lstrip()) == indent]
                if not ends:
                    errors.append(f"exclusion on line {number}: no end for the block at {name}:{index}")
                    continue
                last = ends[0]
            for line in range(index, last + 1):
                lines[(name, line)] = reason
    return lines, errors


def plan_points(path):
    """Cover point names in the test plan's cover point table, with the row each belongs to."""
    text = open(path).read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]{3,}\n|\Z)", text, re.M | re.S)
    if not section:
        return None
    rows = []
    for row in re.split(r"^   \* - ", section.group(1), flags=re.M)[1:]:
        cells = re.split(r"^     - ", row, flags=re.M)
        title = " ".join(cells[0].split())
        names = re.findall(r"``([A-Za-z_][\w.\[\]]*)``", cells[2]) if len(cells) > 2 else []
        rows.append((title, names))
    return rows[1:]


def figures(code, spans, excluded, names):
    """Return (lines hit, lines, arms hit, arms) over a set of files."""
    line_counts = collections.defaultdict(int)
    arm_hit = arm_all = 0
    for key, count in code.items():
        name, line, _, kind = key
        if name not in names or (name, line) in excluded:
            continue
        for covered in spans[key]:
            if (name, covered) not in excluded:
                line_counts[(name, covered)] += count
        if kind in ARMS:
            arm_all += 1
            arm_hit += 1 if count else 0
    line_hit = sum(1 for count in line_counts.values() if count)
    return line_hit, len(line_counts), arm_hit, arm_all


def percent(hit, total):
    return f"{hit:5d}/{total:<5d} {100.0 * hit / total:6.1f}%" if total else f"{'-':>11} {'-':>7}"


def unit_of(name):
    parts = name.split(os.sep)
    if parts[1] in ("interfaces", "ram"):
        return parts[1]
    return os.path.splitext(parts[-1])[0].split("_")[1]


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the shipped RTL under Verilator")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--units", default=None, help="unit testbenches (default every dv/unit/*/tb.f)")
    parser.add_argument("--top-tests", default=None, help="cocotb modules (default every dv/tests/test_*.py)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--max-jobs", type=int, default=0,
                        help="jobs at most, counting those run on free job slots of the calling make (default --jobs)")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per build or run, seconds")
    parser.add_argument("--line-threshold", type=float, default=90.0)
    parser.add_argument("--branch-threshold", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true", help="judge the data of the last run again")
    parser.add_argument("--save-timings", action="store_true",
                        help="rewrite dv/coverage_timings.txt with the times of this run")
    args = parser.parse_args()
    args.max_jobs = max(args.max_jobs, args.jobs)

    out = os.path.abspath(args.build)
    os.makedirs(out, exist_ok=True)
    units = args.units.split() if args.units is not None else sorted(
        os.path.basename(os.path.dirname(path)) for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tb.f")))
    modules = args.top_tests.split() if args.top_tests is not None else sorted(
        os.path.splitext(os.path.basename(path))[0] for path in glob.glob(os.path.join(ROOT, "dv", "tests", "test_*.py")))
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout.strip()
    shipped = sorted({relative(path) for path in expand_file_list(SHIPPED_LIST) if path.endswith(".sv")})
    started = time.time()
    problems = []

    # Read the exclusions and the test plan before anything runs
    code_entries, point_exclusions, errors = read_exclusions(EXCLUSIONS)
    excluded, match_errors = match_exclusions(code_entries)
    problems += errors + match_errors
    for name, line in excluded:
        if name not in shipped:
            problems.append(f"exclusion names {name}, which is not a measured file")
    every_test = {f"{module}.{test}" for path in glob.glob(os.path.join(ROOT, "dv", "tests", "test_*.py"))
                  for module in [os.path.splitext(os.path.basename(path))[0]] for test in module_tests(module)}
    for name in excluded_runs(EXCLUSIONS):
        if name not in every_test:
            problems.append(f"simulator-only entry {name} names no top-level test")
    for name in excluded_units(EXCLUSIONS):
        if not os.path.exists(os.path.join(ROOT, "dv", "unit", name, "tb.f")):
            problems.append(f"simulator-only entry {name} names no unit testbench")
    planned = plan_points(TEST_PLAN)
    if planned is None:
        problems.append("no cover point table in the test plan")
        planned = []
    log(f"{len(units)} unit testbenches, {len(modules)} top-level modules, {args.jobs} jobs, "
        f"up to {args.max_jobs} on free job slots of make")

    # Build and run every testbench: the top-level build first, then the longest first by the
    # times of this build folder's last run, or else of dv/coverage_timings.txt
    timings_path = os.path.join(out, "timings.txt")
    timings = read_timings(TIMINGS)
    timings.update(read_timings(timings_path))
    runs_path = os.path.join(out, "runs.json")
    if args.report_only:
        # Judge the data of the last run again, for example after an exclusion changed
        if not os.path.exists(runs_path):
            log(f"FAIL coverage: --report-only needs the runs of an earlier call in {runs_path}")
            return 1
        results = [(name, error, data, set(read)) for name, error, data, read in json.load(open(runs_path))]
        log(f"report only, on the {len(results)} runs recorded in {runs_path}")
    else:
        results, cpu_seconds = run_jobs(units, modules, out, args, timings, started)
        log(f"builds and runs took {cpu_seconds:.0f} s of CPU time")
        write_timings(timings_path, timings)
        if args.save_timings:
            write_timings(TIMINGS, {name: seconds for name, seconds in timings.items() if name in every_run()},
                          TIMINGS_HEADER)
        with open(runs_path, "w") as handle:
            json.dump([(name, error, data, sorted(read)) for name, error, data, read in results], handle)
    results.sort(key=lambda result: result[0])
    simulator_only = excluded_units(EXCLUSIONS)
    for unit in units:
        if unit in UNIT_PARTS and unit not in simulator_only and all(not result[1] for result in results if result[0].split()[1] == unit):
            problems += check_parts(unit, out)
    failures = [result for result in results if result[1]]
    data_files = [result[2] for result in results if result[2]]
    read = set().union(*(result[3] for result in results if not result[1]))

    # Merge the passing runs
    merged = os.path.join(out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if data_files:
        subprocess.run(["verilator_coverage", "--write", merged, *data_files], check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotate"), merged], cwd=ROOT,
                       check=True, stdout=subprocess.DEVNULL)
        code, spans, covers, where = parse_data(merged)
    else:
        code, spans, covers, where = collections.Counter(), {}, collections.Counter(), {}

    # Sort every shipped file into measured, no points, or not measured
    with_points = {key[0] for key in code}
    measured = [name for name in shipped if name in with_points]
    empty = [name for name in shipped if name not in with_points and name in read]
    missing = [name for name in shipped if name not in with_points and name not in read]

    # Write the report
    report = [HEADER.format(version=version, flags=" ".join(BUILD_FLAGS), seed=args.seed,
                            line_threshold=args.line_threshold, branch_threshold=args.branch_threshold)]
    report.append("Runs")
    for name, error, _, _ in results:
        report.append(f"  {name:32} {'FAIL' if error else 'pass'}")
    for name, error, _, _ in failures:
        report.append(f"\nFAIL {name}: " + error.rstrip().replace("\n", "\n    "))
    report.append("\nNot measured" if missing else "\nNot measured: none")
    for name in missing:
        runs = [result[0] for result in failures if name in result[3]]
        report.append(f"  {name:40} " + ("only in failed runs: " + ", ".join(runs) if runs else "in no testbench"))
        problems.append(f"{name} is measured by no passing run")
    report.append("\nNo coverage points, though read by a passing build (declarations, instances and continuous "
                  "assignments only): " + (" ".join(os.path.basename(name) for name in empty) or "none"))

    # List the exclusions with what they took out
    report.append(f"\nExclusions ({os.path.relpath(EXCLUSIONS, ROOT)})")
    spans_excluded = []
    for name, line in sorted(excluded):
        last = spans_excluded[-1] if spans_excluded else None
        if last and last[0] == name and last[2] == line - 1 and last[3] == excluded[(name, line)]:
            spans_excluded[-1] = (name, last[1], line, last[3])
        else:
            spans_excluded.append((name, line, line, excluded[(name, line)]))
    for name, first, last, reason in spans_excluded:
        hits = sum(count for (file, start, _, _), count in code.items() if file == name and first <= start <= last)
        note = f", reached {hits} times" if hits else ""
        where_lines = f"{first}-{last}" if last > first else f"{first}"
        report.append(f"  {name}:{where_lines}{note}: {reason}")
    for point, reason in sorted(point_exclusions.items()):
        report.append(f"  {point}: {reason}")

    # Tabulate lines and arms per file and per unit
    table = [f"\n{'File':40} {'Lines':>19} {'Branch arms':>19}"]
    for name in measured:
        table.append(f"{name:40} {percent(*figures(code, spans, excluded, {name})[:2])} "
                     f"{percent(*figures(code, spans, excluded, {name})[2:])}")
    summary = [f"\n{'Unit':40} {'Lines':>19} {'Branch arms':>19}"]
    for unit in sorted({unit_of(name) for name in measured}):
        result = figures(code, spans, excluded, {n for n in measured if unit_of(n) == unit})
        summary.append(f"{unit:40} {percent(*result[:2])} {percent(*result[2:])}")
    line_hit, line_all, arm_hit, arm_all = figures(code, spans, excluded, set(measured))
    total = f"{'Total (shipped RTL)':40} {percent(line_hit, line_all)} {percent(arm_hit, arm_all)}"

    # Judge the thresholds
    line_rate = 100.0 * line_hit / line_all if line_all else 0.0
    arm_rate = 100.0 * arm_hit / arm_all if arm_all else 0.0
    if line_rate < args.line_threshold:
        problems.append(f"line coverage {line_rate:.1f}% is below {args.line_threshold}%")
    if arm_rate < args.branch_threshold:
        problems.append(f"branch coverage {arm_rate:.1f}% is below {args.branch_threshold}%")

    # Report the test plan's cover points row by row, then any others
    points = [f"\nCover points (count over all passing runs)"]
    listed = set()
    for title, names in planned:
        points.append(f"  {title}")
        if not names:
            points.append("    no cover point named")
            problems.append(f"test plan cover point '{title}' names no cover property or bin")
        for name in names:
            found = sorted(point for point in covers if point == name or point.startswith(name + "."))
            if not found:
                points.append(f"    {name:64} not found")
                problems.append(f"cover point {name} of the test plan is in no passing build")
            for point in found:
                listed.add(point)
                state = str(covers[point]) if covers[point] else "0, " + (
                    "excluded: " + point_exclusions[point] if point in point_exclusions else "NOT REACHED")
                points.append(f"    {point:64} {state}")
    others = sorted(point for point in covers if point not in listed)
    if others:
        points.append("  Not in the test plan")
        for point in others:
            points.append(f"    {point:64} {covers[point]}")
    for point in sorted(covers):
        if covers[point] == 0 and point not in point_exclusions:
            problems.append(f"cover point {point} ({where[point]}) was not reached")
    for point in sorted(point_exclusions):
        if point not in covers and data_files:
            problems.append(f"excluded cover point {point} does not exist")
    reached = sum(1 for point in covers if covers[point])

    verdict = (f"\n{len(results) - len(failures)} of {len(results)} runs passed, {len(measured)} of {len(shipped)} "
               f"shipped files measured, {len(missing)} not measured, {reached} of {len(covers)} cover points "
               f"reached, in {time.time() - started:.0f} s")
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write("\n".join(report + table + [total] + summary + [total] + points + [verdict]) + "\n")

    # Print the summary and the verdict
    log("\n".join(report[1:] + summary + [total] + points + [verdict]))
    log(f"report {os.path.join(out, 'report.txt')}, annotated sources {os.path.join(out, 'annotate')}")
    if not data_files:
        problems.append("no passing run wrote coverage data")
    problems += [f"{name} failed" for name, _, _, _ in failures]
    if problems:
        for problem in problems:
            log(f"FAIL: {problem}")
        log("FAIL coverage")
        return 1
    log(f"PASS coverage: lines {line_rate:.1f}%, branch arms {arm_rate:.1f}%, {reached} of {len(covers)} cover points")
    return 0


if __name__ == "__main__":
    sys.exit(main())
