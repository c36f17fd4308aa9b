#!/usr/bin/env python3
# Line and branch coverage under Verilator

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_cocotb import cocotb_setting, expand_file_list, judge  # noqa: E402

WAIVERS = os.path.join(ROOT, "dv", "coverage.vlt")
BUILD_FLAGS = ["--timing", "--assert", "--coverage-line"]
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
KINDS = ARMS | {"block"}

HEADER = """\
Line and branch coverage of rtl/ under {version}

Sources of the data: each unit testbench in dv/unit is built with verilator --binary {flags}
and run once with +verilator+seed+{seed}. Each top-level cocotb module in dv/tests is run on one
build of atc_tb with the same flags. Only runs that passed (exit status 0 and a PASS line, or
every cocotb test passed and exit status 0) are merged, with verilator_coverage --write.
A module whose name ends in _random_init runs with +verilator+rand+reset+2, which randomizes
every variable of the model at time zero, the testbench's own included.

Points. --coverage-line places one counter on every straight-line block and on every arm of a
decision. Each point names its file, line, column, kind and the source lines (field S) it
executes. Verilator 5.052 types most if/else arm pairs and every ?: arm "branch", and case
items, the then-arm of an if that an else-if follows, and some if/else pairs "line"; the figures
below do not depend on that type. An if without else still has a point for its else arm.
Counts of one point are summed over all instances and runs.

Line coverage: covered lines / lines of the DA records that verilator_coverage --write-info
writes for the merged data. A line is listed when a point names it (its S lines and its own
line), and covered when such a point has a non-zero count.

Branch coverage: covered arms / arms, where an arm is a distinct (file, line, column, kind) point
of kind if, else, elsif, case, cond_then or cond_else, of either Verilator type. Kind block
(the body of a process, function or begin-end) is not an arm. A case statement without a default
item has no point for a value that matches no item, so that path is not counted.

Exclusions: none. Checker files in rtl/check count like the design files.
"""


def log(message):
    print(message, flush=True)


def execute(command, log_path, timeout, cwd=ROOT, env=None):
    """Run a command into a log file; return its exit status (None on a time-out)."""
    with open(log_path, "w") as handle:
        try:
            return subprocess.run(command, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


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


def run_unit(unit, out, args):
    """Build and run one unit testbench; return (name, error or None, data file, files read)."""
    name = f"unit {unit}"
    build = os.path.join(out, "unit", unit)
    os.makedirs(build, exist_ok=True)
    data = os.path.join(build, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)

    # Build the testbench
    command = ["verilator", "--binary", *BUILD_FLAGS, WAIVERS, "-f", f"dv/unit/{unit}/tb.f",
               "--top-module", f"tb_atc_{unit}", "--Mdir", build, "-o", "sim", "-j", str(args.build_jobs)]
    status = execute(command, os.path.join(build, "build.log"), args.timeout)
    if status != 0:
        return name, failure("build", status, os.path.join(build, "build.log"), args.timeout), None, set()

    # Run it and judge it as make test does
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


def build_top(out, args):
    """Build atc_tb for cocotb; return an error or None."""
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    build = os.path.join(out, "top", "build")
    try:
        runner.build(sources=expand_file_list(os.path.join(ROOT, "dv", "tb", "atc_tb.f")), hdl_toplevel="atc_tb",
                     build_dir=build, build_args=BUILD_FLAGS, timescale=("1ns", "1ps"), always=True,
                     log_file=os.path.join(out, "top", "build.log"))
    except (Exception, SystemExit) as error:
        return f"build failed ({error})\n" + tail(os.path.join(out, "top", "build.log"))
    return None


def run_top(module, out, args):
    """Run one cocotb module on the Verilator build; return (name, error or None, data file, files read)."""
    name = f"top {module}"
    build = os.path.join(out, "top", "build")
    work = os.path.join(out, "top", module)
    os.makedirs(work, exist_ok=True)
    data = os.path.join(work, "coverage.dat")
    results = os.path.join(work, "results.xml")
    for path in (data, results):
        if os.path.exists(path):
            os.remove(path)

    # Set up cocotb as dv/run_cocotb.py does
    env = dict(os.environ)
    env["COCOTB_TEST_MODULES"] = module
    env["COCOTB_TOPLEVEL"] = "atc_tb"
    env["COCOTB_RESULTS_FILE"] = results
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["PYGPI_PYTHON_BIN"] = sys.executable
    env["GPI_USERS"] = cocotb_setting("--libpython") + ";" + cocotb_setting("--pygpi-entry-point")
    env["PYTHONPATH"] = os.pathsep.join([os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")])

    # Randomize every variable at time zero for the random-state modules
    command = [os.path.join(build, "atc_tb"), f"+verilator+seed+{args.seed}", f"+verilator+coverage+file+{data}"]
    if module.endswith("_random_init"):
        command.append("+verilator+rand+reset+2")
    status = execute(command, os.path.join(work, "sim.log"), args.timeout, cwd=work, env=env)
    if status is None or not os.path.exists(results):
        return name, failure("run", status, os.path.join(work, "sim.log"), args.timeout), None, read_files(build)
    passed, failed, failures = judge(results)
    if passed + failed == 0 or failed or status != 0:
        detail = f"{passed} passed, {failed} failed, status {status}: {' '.join(failures)}"
        return name, detail + "\n" + tail(os.path.join(work, "sim.log")), None, read_files(build)
    if not os.path.exists(data):
        return name, "passed but wrote no coverage data", None, set()
    return name, None, data, read_files(build)


def rtl_name(path):
    name = os.path.relpath(os.path.join(ROOT, path), ROOT)
    return name if name.startswith("rtl" + os.sep) else None


def parse_lines(path):
    """Read the line counts of RTL files from the lcov records of verilator_coverage."""
    lines = collections.defaultdict(dict)
    name = None
    for number, raw in enumerate(open(path), 1):
        tag, _, value = raw.strip().partition(":")
        if tag == "SF":
            name = rtl_name(value)
        elif tag == "DA" and re.fullmatch(r"\d+,\d+", value):
            if name:
                line, count = value.split(",")
                lines[name][int(line)] = int(count)
        elif tag not in ("TN", "BRDA", "BRF", "BRH", "LF", "LH", "end_of_record"):
            sys.exit(f"FAIL: unparsed line {number} of {path}")
    return lines


def parse_arms(path):
    """Sum the merged counts of the branch arms per (file, line, column, kind)."""
    arms = collections.Counter()
    for number, raw in enumerate(open(path), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)\n?", raw)
        if not match:
            sys.exit(f"FAIL: unparsed line {number} of {path}")
        fields = dict(re.findall("\x01([^\x02]*)\x02([^\x01]*)", match.group(1)))
        if fields.get("t") not in ("line", "branch") or fields.get("o") not in KINDS or "l" not in fields:
            sys.exit(f"FAIL: unexpected coverage point on line {number} of {path}: {fields}")
        name = rtl_name(fields["f"])
        if name and fields["o"] in ARMS:
            arms[(name, int(fields["l"]), int(fields.get("n", 0)), fields["o"])] += int(match.group(2))
    return arms


def figures(arms, lines, names):
    """Return (lines hit, lines, arms hit, arms) over a set of files."""
    line_hit = sum(1 for name in names for count in lines[name].values() if count)
    line_all = sum(len(lines[name]) for name in names)
    counts = [count for (name, _, _, _), count in arms.items() if name in names]
    return line_hit, line_all, sum(1 for count in counts if count), len(counts)


def percent(hit, total):
    return f"{hit:5d}/{total:<5d} {100.0 * hit / total:6.1f}%" if total else f"{'-':>11} {'-':>7}"


def unit_of(name):
    parts = name.split(os.sep)
    if parts[1] in ("interfaces", "ram"):
        return parts[1]
    return os.path.splitext(parts[-1])[0].split("_")[1]


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of rtl/ under Verilator")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--units", default=None, help="unit testbenches (default every dv/unit/*/tb.f)")
    parser.add_argument("--top-tests", default=None, help="cocotb modules (default every dv/tests/test_*.py)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit per build or run, seconds")
    args = parser.parse_args()

    out = os.path.abspath(args.build)
    os.makedirs(out, exist_ok=True)
    units = args.units.split() if args.units is not None else sorted(
        os.path.basename(os.path.dirname(path)) for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tb.f")))
    modules = args.top_tests.split() if args.top_tests is not None else sorted(
        os.path.splitext(os.path.basename(path))[0] for path in glob.glob(os.path.join(ROOT, "dv", "tests", "test_*.py")))
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout.strip()
    started = time.time()

    # Build and run every testbench
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = [pool.submit(run_unit, unit, out, args) for unit in units]
        top_build = pool.submit(build_top, out, args) if modules else None
        if top_build is not None:
            log("build top atc_tb")
            error = top_build.result()
            if error:
                results += [(f"top {module}", "not run, " + error, None, set()) for module in modules]
            else:
                log("top atc_tb built")
                pending += [pool.submit(run_top, module, out, args) for module in modules]
        for future in concurrent.futures.as_completed(pending):
            result = future.result()
            results.append(result)
            state = "FAIL, " + result[1].splitlines()[0] if result[1] else "pass"
            log(f"{result[0]}: {state} at {time.time() - started:.0f} s")
    results.sort(key=lambda result: result[0])
    failures = [result for result in results if result[1]]
    data_files = [result[2] for result in results if result[2]]
    read = set().union(*(result[3] for result in results if not result[1]))

    # Merge the passing runs
    merged = os.path.join(out, "merged.dat")
    for path in (merged, os.path.join(out, "merged.info")):
        if os.path.exists(path):
            os.remove(path)
    if data_files:
        subprocess.run(["verilator_coverage", "--write", merged, *data_files], check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--write-info", os.path.join(out, "merged.info"), merged], check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotate"), merged], cwd=ROOT,
                       check=True, stdout=subprocess.DEVNULL)
        arms, lines = parse_arms(merged), parse_lines(os.path.join(out, "merged.info"))
    else:
        arms, lines = collections.Counter(), collections.defaultdict(dict)

    # Sort every RTL file into measured, no points, or not measured
    rtl = sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True))
    measured = [name for name in rtl if name in lines]
    empty = [name for name in rtl if name not in lines and name in read]
    missing = [name for name in rtl if name not in lines and name not in read]

    # Write the report
    report = [HEADER.format(version=version, flags=" ".join(BUILD_FLAGS), seed=args.seed)]
    report.append("Runs")
    for name, error, _, _ in results:
        report.append(f"  {name:32} {'FAIL' if error else 'pass'}")
    for name, error, _, _ in failures:
        report.append(f"\nFAIL {name}: " + error.rstrip().replace("\n", "\n    "))
    report.append("\nNot measured" if missing else "\nNot measured: none")
    for name in missing:
        runs = [result[0] for result in failures if name in result[3]]
        report.append(f"  {name:40} " + ("only in failed runs: " + ", ".join(runs) if runs else "in no testbench"))
    report.append("\nNo coverage points, though read by a passing build (declarations, instances and continuous "
                  "assignments only, or a module that no passing testbench instantiates): "
                  + (" ".join(os.path.basename(name) for name in empty) or "none"))
    table = [f"\n{'File':40} {'Lines':>19} {'Branch arms':>19}"]
    for name in measured:
        line_hit, line_all, arm_hit, arm_all = figures(arms, lines, {name})
        table.append(f"{name:40} {percent(line_hit, line_all)} {percent(arm_hit, arm_all)}")
    summary = [f"\n{'Unit':40} {'Lines':>19} {'Branch arms':>19}"]
    for unit in sorted({unit_of(name) for name in measured}):
        line_hit, line_all, arm_hit, arm_all = figures(arms, lines, {n for n in measured if unit_of(n) == unit})
        summary.append(f"{unit:40} {percent(line_hit, line_all)} {percent(arm_hit, arm_all)}")
    line_hit, line_all, arm_hit, arm_all = figures(arms, lines, set(measured))
    total = f"{'Total (measured files)':40} {percent(line_hit, line_all)} {percent(arm_hit, arm_all)}"
    verdict = (f"\n{len(results) - len(failures)} of {len(results)} runs passed, {len(measured)} of {len(rtl)} RTL "
               f"files measured, {len(missing)} not measured, in {time.time() - started:.0f} s")
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write("\n".join(report + table + [total] + summary + [total, verdict]) + "\n")

    # Print the summary
    log("\n".join(report[1:] + summary + [total, verdict]))
    log(f"report {os.path.join(out, 'report.txt')}, annotated sources {os.path.join(out, 'annotate')}")
    if failures or not data_files:
        log("FAIL coverage: " + ", ".join(name for name, _, _, _ in failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
