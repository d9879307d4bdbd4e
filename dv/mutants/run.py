#!/usr/bin/env python3
# =============================================================================
# run.py : runs each mutant of the table against its test
# =============================================================================
"""Runs the mutants of dv/mutants/table.csv.

Run from the repository root: python3 dv/mutants/run.py [-j JOBS] [--pending] [ID ...]

Rows of units not listed in dv/mutants/units.txt are pending and are not run
unless --pending is given. Every mutant runs in its own copy of rtl/, dv/ and
tools/ under BUILD/mutants/ID/, where BUILD is $HEP_BUILD (default build).
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path("dv/mutants/table.csv")
UNITS = Path("dv/mutants/units.txt")
BUILD = Path(os.environ.get("HEP_BUILD", "build")) / "mutants"
EQY = Path("dv/mutants/eqy")
COPIED = ("rtl", "dv", "tools")

# Wall-clock limits of one run and of one equivalence proof, in seconds
TIMEOUT = os.environ.get("HEP_SIM_TIMEOUT", "300")
EQY_TIMEOUT = os.environ.get("HEP_EQY_TIMEOUT", "1200")

# Partitions that an equivalence proof solves at once, set from -j. The proof
# of the TX DMA top has over 2,500 partitions of about a second each.
EQY_JOBS = 1

# Outcomes that count as a pass and as a failure of the check
PASSED = {"killed", "equivalent"}
FAILED = {"survived", "not built", "gone", "timed out", "no result", "no test"}

# =============================================================================
# Inputs
# =============================================================================


def active_units():
    if not UNITS.is_file():
        sys.exit(f"run.py: {UNITS} missing")
    words = [line.split("#")[0].strip() for line in UNITS.read_text().splitlines()]
    return {word for word in words if word}


def test_entry(unit, name):
    """(top, seed, options) of a test from the unit's tests.txt, or None."""
    path = Path("dv/unit") / unit / "tests.txt"
    if not path.is_file():
        return None
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == name and len(fields) >= 3:
            options = [field for field in fields[3:] if field != "xfail"]
            return fields[1], fields[2], options
    return None


def build_check(root, sim_list, top, options):
    """Elaborates the test's file list with slang. Returns the error text or ''."""
    parameters = [option for option in options if option.startswith("-G")]
    # The simulator takes a testbench name used before its declaration, so slang does too
    result = subprocess.run(["slang", "--top", top, "-f", sim_list, "-q", "--error-limit", "3",
                             "--allow-use-before-declare", *parameters],
                            cwd=root, capture_output=True, text=True)
    if result.returncode == 0:
        return ""
    lines = [line for line in (result.stdout + result.stderr).splitlines() if "error" in line]
    return lines[0].strip() if lines else f"slang exit {result.returncode}"


# =============================================================================
# One mutant
# =============================================================================


def locate(root, row):
    """(file, line) of the row's old text in the copy, or (None, reason).

    The text at the recorded line is taken first. Otherwise it must occur
    exactly once in the recorded file and the unit's other files, which
    covers a line moved within its file or into a file split out of it.
    """
    recorded = Path(row["file"])
    path = root / recorded
    if path.is_file():
        lines = path.read_text().splitlines()
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            return recorded, number
    files = [recorded] + sorted({file.relative_to(root) for file in (root / "rtl").glob(f"*/hep_{row['unit']}*.sv")}
                                - {recorded})
    matches = [(file, number) for file in files if (root / file).is_file()
               for number, line in enumerate((root / file).read_text().splitlines(), start=1)
               if line.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]
    if not matches:
        return None, "old text not found in the file or the unit's other files"
    places = ", ".join(f"{file.name}:{number}" for file, number in matches)
    return None, f"old text found {len(matches)} times ({places}), the table's line must name one"


def apply(root, row):
    """Writes the mutant into the copy. Returns (outcome, detail)."""
    file, number = locate(root, row)
    if file is None:
        return ("no result" if "times" in number else "gone"), number
    path = root / file
    lines = path.read_text().splitlines(keepends=True)
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    moved = file != Path(row["file"]) or number != int(row["line"])
    return "", f"line now at {file}:{number}" if moved else ""


def simulate(root, unit, entry):
    """Runs a test through the hook in root. Returns (status, log text)."""
    top, seed, options = entry
    log = root / "out" / "sim.log"
    log.unlink(missing_ok=True)
    environment = dict(os.environ, HEP_SIM_TIMEOUT=TIMEOUT)
    status = subprocess.run(["tools/sim.sh", f"dv/unit/{unit}/sim.f", top, seed, "out", *options], cwd=root,
                            env=environment, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL).returncode
    return status, log.read_text(errors="replace") if log.is_file() else ""


def test_passed(status, text):
    return status == 0 and "TEST FAILED" not in text and re.search(r"^TEST PASSED", text, re.MULTILINE)


def baseline_check(unit, name):
    """Builds and runs the unmutated test in its own copy. Returns the reason it
    cannot serve, or ''."""
    entry = test_entry(unit, name)
    if entry is None:
        return ""
    root = BUILD / f"base_{name}"
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    for folder in COPIED:
        shutil.copytree(folder, root / folder, symlinks=True)
    error = build_check(root, f"dv/unit/{unit}/sim.f", entry[0], entry[2])
    if error:
        return f"unmutated build check fails: {error}"
    status, text = simulate(root, unit, entry)
    return "" if test_passed(status, text) else f"unmutated {name} does not pass (hook exit {status})"


def run_mutant(row, baseline):
    identifier, unit = row["id"], row["unit"]
    entry = test_entry(unit, row["test"])
    if entry is None:
        return "no test", f"test {row['test']} not in dv/unit/{unit}/tests.txt"
    top, seed, options = entry
    if baseline.get(row["test"]):
        return "no result", baseline[row["test"]]

    # Copy of the tree
    root = BUILD / identifier
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    for folder in COPIED:
        shutil.copytree(folder, root / folder, symlinks=True)

    outcome, moved = apply(root, row)
    if outcome:
        return outcome, moved

    error = build_check(root, f"dv/unit/{unit}/sim.f", top, options)
    if error:
        return "not built", error

    status, text = simulate(root, unit, entry)
    note = f"{moved}, " if moved else ""
    if status == 124 or "sim.sh: stopped after" in text:
        return "timed out", f"{note}wall-clock limit {TIMEOUT} s"
    finished = re.search(r"^TEST (PASSED|FAILED)", text, re.MULTILINE)
    if not finished:
        first = next((line for line in text.splitlines() if re.search(r"error|fatal", line, re.I)), "")
        return "no result", f"{note}hook exit {status}, no TEST line: {first.strip()[:100]}"
    if test_passed(status, text):
        if proved(row):
            return prove(row, note)
        return "survived", f"{note}{row['test']} passed"
    first = next((line for line in text.splitlines() if re.search(r"error|FAILED", line)), "")
    return "killed", f"{note}{first.strip()[:100]}"


def prove(row, note):
    """Runs the row's equivalence proof on the file with the mutant."""
    config = EQY / f"{row['id']}.eqy"
    if not config.is_file():
        return "survived", f"{note}equivalence proof {config} missing"
    work = BUILD / "eqy" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    file, number = locate(Path("."), row)
    if file is None:
        return "no result", number
    lines = file.read_text().splitlines(keepends=True)
    (work / "gold.sv").write_text("".join(lines))
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"])
    (work / "gate.sv").write_text("".join(lines))
    (work / "proof.eqy").write_text(config.read_text().replace("@ROOT@", str(Path.cwd())))
    try:
        subprocess.run(["eqy", "-j", str(EQY_JOBS), "-f", "proof.eqy"], cwd=work, stdout=subprocess.DEVNULL,
                       stderr=subprocess.DEVNULL, timeout=int(EQY_TIMEOUT))
    except subprocess.TimeoutExpired:
        return "survived", f"{note}equivalence proof stopped after {EQY_TIMEOUT} s"
    if (work / "proof" / "PASS").is_file():
        return "equivalent", f"{note}proved by eqy: {row['waiver'].strip()[4:].strip()}"
    return "survived", f"{note}equivalence proof did not pass, see {work}"


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--pending", action="store_true", help="run rows of pending units as well")
    parser.add_argument("ids", nargs="*", help="rows to run (default: all)")
    arguments = parser.parse_args()
    global EQY_JOBS
    EQY_JOBS = arguments.jobs

    with TABLE.open(newline="") as handle:
        rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    if not rows:
        print("run.py: no rows to run")
        print("0 passed, 1 failed")
        return 1
    units = active_units()
    waivers = [row for row in rows if row["waiver"].strip() and not proved(row)]
    if len(waivers) > 2:
        sys.exit("run.py: more than two waived rows")

    run_rows = [row for row in rows if arguments.pending or row["unit"] in units]

    # A kill counts only against a test that passes unmutated
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        tests = sorted({(row["unit"], row["test"]) for row in run_rows})
        baseline = dict(zip((name for _, name in tests), pool.map(lambda test: baseline_check(*test), tests)))
        results = dict(zip((row["id"] for row in run_rows),
                           pool.map(lambda row: run_mutant(row, baseline), run_rows)))

    # Report
    passed = failed = 0
    counts = {}
    BUILD.mkdir(parents=True, exist_ok=True)
    with (BUILD / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "test", "outcome", "detail"])
        for row in rows:
            outcome, detail = results.get(row["id"], ("pending", f"unit {row['unit']} not in {UNITS}"))
            if outcome == "survived" and row["waiver"].strip() and not proved(row):
                outcome, detail = "waived", row["waiver"].strip()
            counts[outcome] = counts.get(outcome, 0) + 1
            passed += outcome in PASSED
            failed += outcome in FAILED
            writer.writerow([row["id"], row["unit"], row["test"], outcome, detail])
            print(f"{outcome.upper():<10} {row['id']}  {row['unit']:<12} {row['class']:<8} "
                  f"{row['operator']:<6} {row['test']:<18} {detail}")

    print()
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    if counts.get("pending"):
        print(f"pending rows were not run and are not counted as passed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


def proved(row):
    """A row whose survival an equivalence proof in dv/mutants/eqy explains."""
    return row["waiver"].strip().startswith("eqy:")


if __name__ == "__main__":
    sys.exit(main())
