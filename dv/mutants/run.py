#!/usr/bin/env python3
"""Apply each drawn fault to a copy of the project and run its test."""

import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
WORK = ROOT / "build" / "mutants"
COPIED = ["rtl", "dv", "tools", "Makefile"]

# Survivors that no test can catch, with their reasons in README.rst
WAIVED = {"M21", "M22"}
EQUIVALENCE = """[gold]
read_slang --allow-toplevel-iface-ports {gold} --top {module}
prep -top {module}

[gate]
read_slang --allow-toplevel-iface-ports {gate} --top {module}
prep -top {module}

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
"""


def design_files(base):
    # Expand the shipped file list into absolute paths under base
    files = []
    for line in (base / "rtl" / "atc_top.f").read_text().split():
        if line == "-f":
            continue
        if line.endswith(".f"):
            files += [str(base / name) for name in (base / line).read_text().split()]
        else:
            files.append(str(base / line))
    return " ".join(files)


def proved_equivalent(copy, path):
    # A survivor may still be a fault that changes nothing: ask eqy
    module = re.search(r"^module\s+(\w+)", (ROOT / path).read_text(), re.M).group(1)
    config = copy / "equivalence.eqy"
    config.write_text(EQUIVALENCE.format(gold=design_files(ROOT), gate=design_files(copy), module=module))
    result = subprocess.run(["eqy", "-f", config.name, "-d", "equivalence"], cwd=copy,
                            capture_output=True, text=True)
    (copy / "equivalence.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def main():
    rows = [row.split("\t") for row in TABLE.read_text().splitlines()[1:]]
    wanted = set(sys.argv[1:])
    if wanted:
        rows = [row for row in rows if row[0] in wanted]
    survivors, unbuilt, equivalent, waived = [], [], [], []
    for ident, unit, path, line, kind, old, new, test in rows:
        copy = WORK / ident
        shutil.rmtree(copy, ignore_errors=True)
        copy.mkdir(parents=True)
        for item in COPIED:
            source = ROOT / item
            if source.is_dir():
                shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("__pycache__"))
            else:
                shutil.copy2(source, copy / item)
        target = copy / path
        lines = target.read_text().splitlines(True)
        number = int(line)
        if number > len(lines) or lines[number - 1].strip() != old:
            # Follow a line that moved to the nearest place with the same text
            matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
            if not matches:
                print(f"{ident} {path}:{line} line is gone")
                unbuilt.append(ident)
                continue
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
            print(f"{ident} {unit} {kind}: did not build, see {copy / 'build.log'}")
            unbuilt.append(ident)
            continue
        result = subprocess.run(["make", "-s", test], cwd=copy, capture_output=True, text=True)
        (copy / "run.log").write_text(result.stdout + result.stderr)
        if result.returncode == 0 and ident in WAIVED:
            print(f"{ident} {unit} {kind}: survived {test}, waived")
            waived.append(ident)
        elif result.returncode == 0 and proved_equivalent(copy, path):
            print(f"{ident} {unit} {kind}: survived {test}, proved equivalent")
            equivalent.append(ident)
        elif result.returncode == 0:
            print(f"{ident} {unit} {kind}: SURVIVED ({test})")
            survivors.append(ident)
        else:
            print(f"{ident} {unit} {kind}: killed by {test}")
    print(f"{len(rows)} faults, {len(survivors)} survived, {len(equivalent)} proved equivalent, "
          f"{len(waived)} waived, {len(unbuilt)} did not build or lost their line")
    sys.exit(1 if survivors or unbuilt else 0)


if __name__ == "__main__":
    main()
