#!/usr/bin/env python3
"""Build and run one cocotb test module on the simulator, then judge results.xml.

The simulator command comes from the environment: ATC_SIM (the command),
ATC_SIM_ARGS (its cocotb VPI arguments), and optionally ATC_SIM_SEED_ARG,
ATC_SIM_RANDOM_INIT_ARGS and ATC_SIM_PARAM_ARG (the option that sets a
parameter of the top). The project Makefile sets them. A module whose name
ends in _random_init always runs from random initial design state, and one
whose name ends in _slots_N is built with N TCAM slots.
"""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def expand_file_list(path, seen=None):
    """Flatten a .f list into absolute paths (paths are relative to the repository)."""
    seen = seen if seen is not None else set()
    lines = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                nested = os.path.join(ROOT, line[3:].strip())
                if nested in seen:
                    continue
                seen.add(nested)
                lines += expand_file_list(nested, seen)
            elif line.startswith("+incdir+"):
                lines.append("+incdir+" + os.path.join(ROOT, line[len("+incdir+"):]))
            elif line.startswith(("-", "+")):
                lines.append(line)
            else:
                lines.append(os.path.join(ROOT, line))
    return lines


def cocotb_setting(option):
    result = subprocess.run(
        [sys.executable, "-m", "cocotb_tools.config", option], capture_output=True, text=True, check=True
    )
    return result.stdout.strip()


KNOWN_FAILURES = os.path.join(ROOT, "dv", "tests", "known_failures.txt")

SLOT_COUNT_SUFFIX = re.compile(r"_slots_(\d+)$")


def slot_count_of(module, option):
    """The slot count to build a module at: the option, else the module's name, else None
    (the testbench's default)."""
    if option is not None:
        return option
    match = SLOT_COUNT_SUFFIX.search(module)
    return int(match.group(1)) if match else None


def known_failures(module):
    """Return the tests of a module that the known-issues list expects to fail."""
    names = set()
    with open(KNOWN_FAILURES) as handle:
        for raw in handle:
            line = raw.split("#")[0].strip()
            if not line:
                continue
            listed_module, _, test = line.split()[0].partition("::")
            if not test:
                raise ValueError(f"{KNOWN_FAILURES}: cannot parse '{raw.strip()}'")
            if listed_module == module:
                names.add(test)
    return names


def judge(results_path):
    """Return (passed, failed, names of failures) from a cocotb results file."""
    tree = ElementTree.parse(results_path)
    passed, failed, failures = 0, 0, []
    for case in tree.iter("testcase"):
        bad = case.find("failure") is not None or case.find("error") is not None
        if case.find("skipped") is not None:
            bad = True
        if bad:
            failed += 1
            failures.append(case.get("name"))
        else:
            passed += 1
    return passed, failed, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--module", required=True, help="test module in dv/tests, e.g. test_lookup")
    parser.add_argument("--top", default="atc_tb")
    parser.add_argument("--files", default="dv/tb/atc_tb.f", help="file list, relative to the repository")
    parser.add_argument("--build", default=None, help="build folder (default build/top/<module>)")
    parser.add_argument("--testcase", default=None, help="run only tests whose name matches this regex")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-init", action="store_true", help="start the design from random state")
    parser.add_argument("--slot-count", type=int, default=None,
                        help="TCAM slots of the build (default: from a module name ending in _slots_N, "
                             "else the testbench's)")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit in seconds")
    args = parser.parse_args()

    simulator = os.environ.get("ATC_SIM")
    simulator_args = os.environ.get("ATC_SIM_ARGS")
    if not simulator or not simulator_args:
        print("FAIL: ATC_SIM and ATC_SIM_ARGS must name the simulator and its cocotb arguments")
        return 2

    build = os.path.abspath(args.build or os.path.join(ROOT, "build", "top", args.module))
    os.makedirs(build, exist_ok=True)
    file_list = os.path.join(build, "files.f")
    with open(file_list, "w") as handle:
        handle.write("\n".join(expand_file_list(os.path.join(ROOT, args.files))) + "\n")

    # cocotb settings
    env = dict(os.environ)
    env["COCOTB_TEST_MODULES"] = args.module
    env["COCOTB_TOPLEVEL"] = args.top
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["PYGPI_PYTHON_BIN"] = sys.executable
    env["GPI_USERS"] = cocotb_setting("--libpython") + ";" + cocotb_setting("--pygpi-entry-point")
    paths = [os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")]
    env["PYTHONPATH"] = os.pathsep.join(paths + [env.get("PYTHONPATH", "")]).rstrip(os.pathsep)

    command = shlex.split(simulator) + shlex.split(simulator_args)
    seed_arg = os.environ.get("ATC_SIM_SEED_ARG")
    if seed_arg:
        command += [seed_arg, str(args.seed)]
    if args.random_init or args.module.endswith("_random_init"):
        random_args = os.environ.get("ATC_SIM_RANDOM_INIT_ARGS")
        if not random_args:
            print("FAIL: --random-init needs ATC_SIM_RANDOM_INIT_ARGS")
            return 2
        command += shlex.split(random_args)
    slot_count = slot_count_of(args.module, args.slot_count)
    if slot_count is not None:
        param_arg = os.environ.get("ATC_SIM_PARAM_ARG")
        if not param_arg:
            print("FAIL: a build with its own SLOT_COUNT needs ATC_SIM_PARAM_ARG")
            return 2
        print(f"build {args.top} with SLOT_COUNT {slot_count}", flush=True)
        command += [param_arg, f"SLOT_COUNT={slot_count}"]
    command += ["-f", file_list, "--top", args.top]

    # Run the known failures apart, so that they cannot hide another test's assertion
    # cocotb searches each filter in the test's full name, module.test
    listed_all = "|".join(re.escape(name) for name in sorted(known_failures(args.module)))
    expected = {name for name in known_failures(args.module)
                if not args.testcase or re.search(args.testcase, f"{args.module}.{name}")}
    listed = "|".join(re.escape(name) for name in sorted(expected))
    strict_filter = f"(?=.*(?:{args.testcase or ''}))"
    if listed_all:
        strict_filter = f"^(?!.*\\.(?:{listed_all})$){strict_filter}"
    runs = [("", strict_filter)]
    if expected:
        runs.append(("known", f"\\.(?:{listed})$"))

    passed, failed, known = 0, 0, []
    for name, test_filter in runs:
        env["COCOTB_TEST_FILTER"] = test_filter
        outcome = simulate(command, build, env, args, name)
        if outcome is None:
            return 1
        run_passed, run_failed, failures = outcome
        if name == "known":
            # A design assertion fails the run without naming its test, so every
            # listed test of a run that the simulator failed counts as failing
            known = sorted(expected) if "simulator exit status" in failures else failures
            fixed = sorted(expected - set(known))
            for test in fixed:
                print(f"  listed as a known failure but passed: {test} (take it off the list)")
            failed += len(fixed)
        else:
            passed += run_passed
            failed += run_failed
            if run_passed + run_failed == 0 and not expected:
                print(f"FAIL: {args.module} ran no test")
                return 1
    if known:
        print(f"{len(known)} known failures, listed in dv/tests/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def simulate(command, build, env, args, name):
    """Run the simulator once and return (passed, failed, names of failures)."""
    suffix = f"_{name}" if name else ""
    results = os.path.join(build, f"results{suffix}.xml")
    if os.path.exists(results):
        os.remove(results)
    env = dict(env, COCOTB_RESULTS_FILE=results)
    label = f"{args.module} ({name})" if name else args.module

    print(f"run {label} on {args.top} in {build}", flush=True)
    started = time.time()
    log_path = os.path.join(build, f"sim{suffix}.log")
    sim_errors = []
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=build, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        try:
            for line in process.stdout:
                log.write(line)
                if line.startswith(("ERROR:", "FATAL:")):
                    sim_errors.append(line.strip())
                sys.stdout.write(line)
                sys.stdout.flush()
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            process.kill()
            print(f"FAIL: {label} ran past {args.timeout} s")
            return None
    elapsed = time.time() - started

    if not os.path.exists(results):
        print(f"FAIL: {label} wrote no results (simulator exit {code})")
        return None
    passed, failed, failures = judge(results)
    print(f"{label}: simulator exit {code}, {elapsed:.0f} s")
    for test in failures:
        print(f"  {'known failure' if name == 'known' else 'failed'}: {test}")
    for line in sim_errors[:10]:
        print(f"  simulator: {line}")
    if len(sim_errors) > 10:
        print(f"  simulator: {len(sim_errors) - 10} more errors in {log_path}")
    if code != 0 and failed == 0:
        # An $error or assertion in the simulation fails the run even when
        # every cocotb test passed.
        failed = 1
        failures = failures + ["simulator exit status"]
        print(f"  {'known failure' if name == 'known' else 'failed'}: simulator exit status")
    return passed, failed, failures

if __name__ == "__main__":
    sys.exit(main())
