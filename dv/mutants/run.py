#!/usr/bin/env python3
"""Apply each drawn fault to a copy of the project and run its test."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from functools import partial
from pathlib import Path

import proofs

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
COPIED = ["rtl", "dv", "tools", "Makefile"]

# Survivors that no test can catch and no equivalence proof closes, with their reasons in README.rst
WAIVED = {"M21", "M52"}
# Only the faulted module's own file differs, so every other module and the SRAM macros stay
# black boxes on both sides
EQUIVALENCE_SIDE = """read_slang --allow-toplevel-iface-ports --keep-hierarchy {macros} {files} --top {top}
hierarchy -top {top}
blackbox A:top %n {module}$* %d
prep -top {top}
"""
# Prove the module's own logic as one partition, because one solver run per register takes
# minutes on the larger modules
EQUIVALENCE_STRATEGIES = """[collect *]
group *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
"""


def design_files(base):
    # Expand the shipped file list and the macro models into absolute paths under base
    files = []
    lists = [base / "rtl" / "atc_top.f", base / "rtl" / "ram" / "atc_ram_macros.f"]
    while lists:
        words = lists.pop(0).read_text().split()
        for word in words:
            if word == "-f":
                continue
            if word.endswith(".f"):
                lists.append(base / word)
            else:
                files.append(str(base / word))
    return files


def macro_options(files):
    # Name the SRAM macro models, which the equivalence front end cannot read, as black boxes
    names = []
    for name in files:
        if "/ram/models/RM_" in name:
            names += re.findall(r"^module\s+(\w+)", Path(name).read_text(), re.M)
    return " ".join(f"--blackboxed-module {name}" for name in names)


def parent_modules(module, files):
    # Find the modules that instantiate the faulted one, for a module that cannot be a top alone
    pattern = re.compile(rf"^\s*{module}\s*(#|\w+\s*\()", re.M)
    parents = []
    for name in files:
        text = Path(name).read_text()
        if pattern.search(text):
            parents += re.findall(r"^module\s+(\w+)", text, re.M)[:1]
    return parents


def proved_equivalent(copy, path):
    # A survivor may still be a fault that changes nothing: ask eqy
    module = re.search(r"^module\s+(\w+)", (ROOT / path).read_text(), re.M).group(1)
    gold, gate = design_files(ROOT), design_files(copy)
    macros = macro_options(gold)
    logs = []
    for top in [module] + parent_modules(module, gold):
        config = copy / "equivalence.eqy"
        config.write_text(
            "[gold]\n" + EQUIVALENCE_SIDE.format(macros=macros, files=" ".join(gold), top=top, module=module)
            + "\n[gate]\n" + EQUIVALENCE_SIDE.format(macros=macros, files=" ".join(gate), top=top, module=module)
            + "\n" + EQUIVALENCE_STRATEGIES)
        # Run one partition at a time, because each fault already holds one of the jobs
        result = subprocess.run(["eqy", "-j", "1", "-f", config.name, "-d", "equivalence"], cwd=copy,
                                capture_output=True, text=True)
        logs.append(f"top {top}\n" + result.stdout + result.stderr)
        (copy / "equivalence.log").write_text("\n".join(logs))
        if "Design elaboration failed" not in result.stdout:
            return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    return False


def discharged(folder, runs, log, formal_logs=None):
    # Run each formal run that proves the neighbour's guarantee, on the unmodified project and
    # with the Makefile's limit. A missing tool, a time-out or an undecided run discharges nothing.
    passed = bool(runs)
    folder.mkdir(parents=True, exist_ok=True)
    for run in runs:
        # Take the result of the same run that make formal made before this call, where there is one
        earlier = formal_logs / f"{run}.log" if formal_logs else None
        if earlier and earlier.is_file() and re.search(r"DONE \(PASS, rc=0\)", earlier.read_text()):
            log.append(f"formal run {run}: pass, taken from {earlier}")
            continue
        name, task = run.split(".", 1)
        print(f"formal run {run}", flush=True)
        start = time.monotonic()
        try:
            result = subprocess.run(["timeout", "900", "sby", "-f", "-d", str(folder / run), f"{name}.sby", task],
                                    cwd=ROOT / "dv" / "formal", capture_output=True, text=True)
            text = result.stdout + result.stderr
            ok = result.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", text) is not None
        except OSError as error:
            text, ok = str(error), False
        (folder / f"{run}.log").write_text(text)
        log.append(f"formal run {run}: {'pass' if ok else 'FAIL'} in {time.monotonic() - start:.0f} s, "
                   f"see {folder / (run + '.log')}")
        passed = passed and ok
    return passed


def unit_passes(work, unit, unit_logs=None):
    # Take the result of make's own run of the unit's test where there is one, or else run it on
    # the unmodified project, in a build folder of its own
    earlier = unit_logs / f"{unit}.log" if unit_logs else None
    if earlier and earlier.is_file():
        return re.search(r"^PASS: ", earlier.read_text(), re.M) is not None
    own = work / "own"
    result = subprocess.run(["make", "-s", f"BUILD={own}", f"unit-{unit}"], cwd=ROOT,
                            capture_output=True, text=True)
    log = own / "unit" / f"{unit}.log"
    return result.returncode == 0 and log.is_file() and re.search(r"^PASS: ", log.read_text(), re.M) is not None


def run_row(work, formal_logs, row):
    # Apply one fault to a fresh copy and return its outcome and a report line with its time
    start = time.monotonic()
    outcome, report = apply_row(work, formal_logs, row)
    return outcome, f"{report} ({time.monotonic() - start:.0f} s)"


def apply_row(work, formal_logs, row):
    ident, unit, path, line, kind, old, new, test = row
    copy = work / ident
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for item in COPIED:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy2(source, copy / item)
    target = copy / path
    lines = target.read_text().splitlines(True)
    number = int(line)
    if number > len(lines) or lines[number - 1].strip() != old:
        # Follow a line that moved to the nearest place with the same text
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
        if not matches:
            return "unbuilt", f"{ident} {path}:{line} line is gone"
        number = min(matches, key=lambda match: abs(match - number))
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new + "\n"
    target.write_text("".join(lines))

    # A build error is no kill, so the mutated design must elaborate first
    if test.startswith("unit-"):
        unit_test = test[len("unit-"):]
        elaborate = ["slang", "-q", "-f", f"dv/unit/{unit_test}/tb.f", "--top", f"tb_atc_{unit_test}"]
    else:
        elaborate = ["make", "-s", "lint-slang"]
    build = subprocess.run(elaborate, cwd=copy, capture_output=True, text=True)
    if build.returncode != 0:
        (copy / "build.log").write_text(build.stdout + build.stderr)
        return "unbuilt", f"{ident} {unit} {kind}: did not build, see {copy / 'build.log'}"
    # Keep the copy's build inside the copy, even where the caller's BUILD is an absolute path
    result = subprocess.run(["make", "-s", "BUILD=build", test], cwd=copy, capture_output=True, text=True)
    (copy / "run.log").write_text(result.stdout + result.stderr)
    # A fault in a reset value has a proof of its own, since eqy matches the faulted register, and
    # so has a fault on a module too large for eqy to finish
    if result.returncode == 0 and ident in proofs.PROOFS:
        gold, gate = design_files(ROOT), design_files(copy)
        log = []
        proved = proofs.prove(ident, copy / "proof", gold, gate, macro_options(gold), log)
        runs = proofs.PROOFS[ident].discharged_by
        # Prove the neighbour's guarantee that implies the row's assumption
        covered = proved and bool(runs) and discharged(copy / "discharge", runs, log, formal_logs)
        (copy / "proof.log").write_text("\n".join(log))
        # A waived row's proof is weaker than equivalence, so it backs the waiver and closes nothing
        if proved and ident in WAIVED:
            return "waived", f"{ident} {unit} {kind}: survived {test}, waived, {proofs.PROOFS[ident].kind}"
        # A proof that assumes more of the inputs than start-up does is equivalence in the block
        # only where proved runs of the neighbour discharge the assumption
        if covered and proofs.PROOFS[ident].assumes:
            return "proved", (f"{ident} {unit} {kind}: survived {test}, {proofs.PROOFS[ident].kind}, "
                              f"which {len(runs)} formal runs of the neighbour discharge")
        if proved and proofs.PROOFS[ident].assumes:
            reason = "a formal run of the neighbour failed" if runs else "which closes nothing"
            return "survived", (f"{ident} {unit} {kind}: SURVIVED ({test}), {proofs.PROOFS[ident].kind}, "
                                f"{reason}, see {copy / 'proof.log'}")
        if proved:
            return "proved", f"{ident} {unit} {kind}: survived {test}, {proofs.PROOFS[ident].kind}"
        return "survived", f"{ident} {unit} {kind}: SURVIVED ({test}), not proved, see {copy / 'proof.log'}"
    if result.returncode == 0 and ident in WAIVED:
        return "waived", f"{ident} {unit} {kind}: survived {test}, waived"
    if result.returncode == 0 and proved_equivalent(copy, path):
        return "equivalent", f"{ident} {unit} {kind}: survived {test}, proved equivalent"
    if result.returncode == 0:
        return "survived", f"{ident} {unit} {kind}: SURVIVED ({test}), see {copy / 'run.log'}"
    return "killed", f"{ident} {unit} {kind}: killed by {test}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="faults run at once")
    parser.add_argument("--ci", action="store_true",
                        help="run only the faults of units whose own tests pass")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"),
                        help="build folder, relative to the project root (default $BUILD, else build)")
    parser.add_argument("--unit-logs", type=Path, default=None,
                        help="logs of make's unit tests on the unchanged project, read instead of running them again")
    parser.add_argument("--formal-logs", type=Path, default=None,
                        help="logs of make formal's runs, read instead of running a passed one again")
    args = parser.parse_args()
    work = ROOT / args.build / "mutants"

    rows = [row.split("\t") for row in TABLE.read_text().splitlines()[1:]]
    if args.ids:
        rows = [row for row in rows if row[0] in set(args.ids)]

    # Hold back the faults of units whose own tests fail
    if args.ci:
        units = sorted({row[1] for row in rows})
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            passing = dict(zip(units, pool.map(partial(unit_passes, work, unit_logs=args.unit_logs), units)))
        failing = [unit for unit in units if not passing[unit]]
        for unit in failing:
            count = sum(1 for row in rows if row[1] == unit)
            print(f"unit {unit}: its own test fails, so its {count} faults are not run")
        rows = [row for row in rows if row[1] not in failing]

    # Start the rows with a proof of their own first, since they take longest
    rows.sort(key=lambda row: row[0] not in proofs.PROOFS)
    print(f"running {len(rows)} faults, {args.jobs} at a time", flush=True)
    outcomes = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (outcome, report) in zip(rows, pool.map(partial(run_row, work, args.formal_logs), rows)):
            print(report, flush=True)
            outcomes.setdefault(outcome, []).append(row[0])

    survivors = outcomes.get("survived", [])
    unbuilt = outcomes.get("unbuilt", [])
    print(f"{len(rows)} faults, {len(outcomes.get('killed', []))} killed, {len(survivors)} survived, "
          f"{len(outcomes.get('equivalent', []))} proved equivalent by eqy, "
          f"{len(outcomes.get('proved', []))} proved by a reset proof, {len(outcomes.get('waived', []))} waived, "
          f"{len(unbuilt)} did not build or lost their line")
    sys.exit(1 if survivors or unbuilt else 0)


if __name__ == "__main__":
    main()
