#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point figures in Verilator
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

TARGET = 90.0
FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
         "-Wno-fatal", "-Wno-lint", "-Wno-style"]

# The coverage set-up function holds one call per point, about 37,000 in the
# top-level testbench, and gcc spent over 25 minutes on it at -O1. Code that
# runs once is therefore compiled without optimisation.
MAKE_OPTIONS = "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1"

PLAN = "dv/env/hep_coverage.svh"

# randomize() calls an SMT solver. yices answers several times faster than
# Verilator's default z3, but rejects some queries, and such a run is repeated
# with z3.
SOLVERS = ["yices-smt2 --incremental", "z3 --in"] if shutil.which("yices-smt2") else ["z3 --in"]
SEPARATOR = re.compile("[\x01\x02]")
errors = []


# -----------------------------------------------------------------------------
# File lists and tests
# -----------------------------------------------------------------------------

def read_list(path):
    files = []
    for line in Path(path).read_text().splitlines():
        words = line.split("//")[0].split()
        if words[:1] in (["-f"], ["-F"]):
            files += read_list(words[1])
        elif words and not words[0].startswith(("+", "-")):
            files.append(words[0])
    return files


def design_units():
    """Unit of every design file, one unit per entry of rtl/hep.f."""
    units = {}
    for line in Path("rtl/hep.f").read_text().splitlines():
        words = line.split("//")[0].split()
        if words[:1] == ["-f"]:
            for file in read_list(words[1]):
                units[file] = Path(words[1]).stem.removeprefix("hep_")
        elif words and not words[0].startswith(("+", "-")):
            units[words[0]] = Path(words[0]).stem.removeprefix("hep_")
    return units


def read_tests(folder, out):
    tests = []
    for number, line in enumerate((folder / "tests.txt").read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 3 or not fields[2].isdigit():
            errors.append(f"{folder}/tests.txt:{number}: expected NAME TOP SEED [options]")
            continue
        name, top, seed, options = fields[0], fields[1], fields[2], fields[3:]
        params = sorted(word for word in options if word.startswith("-G"))
        model = out / "models" / folder.name / "__".join([top] + [p[2:] for p in params])
        tests.append({"name": name, "top": top, "seed": seed, "folder": folder,
                      "xfail": "xfail" in options, "params": params, "model": model,
                      "plusargs": [word for word in options if word.startswith("+")],
                      "out": out / "runs" / name})
    return tests


# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------

def build(test):
    model = test["model"]
    model.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *FLAGS, "--top-module", test["top"], "-f", str(test["folder"] / "sim.f"),
               *test["params"], "--Mdir", str(model), "--build-jobs", "2", "-MAKEFLAGS", MAKE_OPTIONS]
    start = time.time()
    with open(model / "build.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    executable = model / f"V{test['top']}"
    if status or not executable.is_file():
        errors.append(f"{model}: build failed, see {model}/build.log")
        return None
    print(f"built {model} in {time.time() - start:.0f} s", flush=True)
    return executable


def run(test, executable, timeout):
    out = test["out"]
    out.mkdir(parents=True, exist_ok=True)
    data = out / "coverage.dat"
    data.unlink(missing_ok=True)
    # Verilator draws a random start for the testbench as well as the design,
    # which the tests are not written for, so every run starts from zeros
    command = [str(executable.resolve()), f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+0",
               f"+verilator+coverage+file+{data.resolve()}", *test["plusargs"]]
    start = time.time()
    for solver in SOLVERS:
        try:
            with open(out / "sim.log", "w") as log:
                status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                                        env=dict(os.environ, VERILATOR_SOLVER=solver)).returncode
        except subprocess.TimeoutExpired:
            status = f"stopped after {timeout} s"
        text = (out / "sim.log").read_text(errors="replace")
        if not re.search(r"Solver (did not answer|died)", text):
            break
    passed = (status == 0 and re.search(r"^TEST PASSED", text, re.M) and "TEST FAILED" not in text
              and not re.search(r"%(Error|Fatal)", text) and data.is_file())
    verdict = {(True, False): "PASS", (False, False): "FAIL",
               (False, True): "XFAIL", (True, True): "XPASS"}[(bool(passed), test["xfail"])]
    print(f"{verdict:<5} {test['name']:<30} {time.time() - start:5.0f} s", flush=True)
    if verdict in ("FAIL", "XPASS"):
        errors.append(f"{test['name']}: {verdict} (exit {status}), see {out}/sim.log")
    return data if passed else None


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def read_points(path):
    """Records of a coverage data file as (fields, count)."""
    points = []
    lines = Path(path).read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        errors.append(f"{path}: not a coverage data file")
        return points
    for line in lines[1:]:
        match = re.fullmatch(r"C '\x01(.*)' (\d+)", line)
        if not match:
            errors.append(f"{path}: unparsed line {line[:80]!r}")
            continue
        words = SEPARATOR.split(match.group(1))
        points.append((dict(zip(words[0::2], words[1::2])), int(match.group(2))))
    return points


def read_table(path, kinds):
    """Lines of exclusions.txt or misses.txt as word lists, checked for a reason."""
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split(None, kinds)
        if not words or words[0].startswith("#"):
            continue
        if len(words) <= kinds:
            errors.append(f"{path}:{number}: expected {kinds} fields and a reason")
            continue
        rows.append(words + [f"{path}:{number}"])
    return rows


def tool(*arguments):
    result = subprocess.run(["verilator_coverage", *arguments], capture_output=True, text=True)
    if result.returncode:
        errors.append(f"verilator_coverage {arguments[0]} failed: {result.stderr.strip()[:200]}")
    return result.stdout


def report(datas, out):
    merged = out / "merged.dat"
    tool("--write", str(merged), *map(str, datas))
    points = read_points(merged)
    units = design_units()
    exclusions = read_table("dv/coverage/exclusions.txt", 3)
    used = set()

    # Instances and parameter sets of one source point merge into one point
    design = {}
    bins = {}
    for fields, count in points:
        kind = fields.get("t")
        if kind == "covergroup" and fields.get("f") == PLAN:
            name = fields["h"].removeprefix("__vlAnonCG_")
            bins[name] = bins.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or fields.get("f") not in units:
            continue
        excluded = [row for row in exclusions if row[0] == fields["f"] and row[2] in (kind, "all")
                    and int(row[1].split("-")[0]) <= int(fields["l"]) <= int(row[1].split("-")[-1])]
        if excluded:
            used.add(excluded[0][-1])
            continue
        key = {name: value for name, value in fields.items() if name != "h"}
        key["page"] = key["page"].split("__")[0]
        key = "".join(f"\x01{name}\x02{value}" for name, value in key.items())
        design[key] = design.get(key, 0) + count
    for row in exclusions:
        if row[-1] not in used:
            errors.append(f"{row[-1]}: exclusion matches no point")

    # Every design file with procedural code must be in the data
    reached = {SEPARATOR.split(key)[SEPARATOR.split(key).index("f") + 1] for key in design}
    for file in units:
        if file not in reached and re.search(r"^\s*always", Path(file).read_text(), re.M):
            errors.append(f"{file}: no coverage point in the data")

    counted = out / "design.dat"
    counted.write_text("# SystemC::Coverage-3\n"
                       + "".join(f"C '{key}' {count}\n" for key, count in sorted(design.items())))
    tool("--annotate", str(out / "annotated"), "--annotate-min", "1", str(counted))

    # Totals from verilator_coverage, per unit from the same points
    totals = {}
    for line in tool("--report", "summary", str(counted)).splitlines()[1:]:
        match = re.fullmatch(r"\s*(\w+)\s*: +[\d.]+% \(\s*(\d+)/\s*(\d+)\)", line)
        if not match:
            errors.append(f"verilator_coverage summary: unparsed line {line!r}")
            continue
        totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    per_unit = {}
    for key, count in design.items():
        fields = dict(zip(*[iter(SEPARATOR.split(key)[1:])] * 2))
        figures = per_unit.setdefault(units[fields["f"]], {"line": [0, 0], "branch": [0, 0]})
        figures[fields["t"]][0] += count > 0
        figures[fields["t"]][1] += 1
    print(f"\n{'Unit':<14}{'Lines':>13}{'%':>8}{'Branches':>13}{'%':>8}")
    for unit, figures in sorted(per_unit.items()):
        line, branch = figures["line"], figures["branch"]
        print(f"{unit:<14}{line[0]:>6}/{line[1]:<6}{percent(*line):>8.1f}"
              f"{branch[0]:>6}/{branch[1]:<6}{percent(*branch):>8.1f}")
    for kind in ("line", "branch"):
        if totals.get(kind) != tuple(sum(f[kind][i] for f in per_unit.values()) for i in (0, 1)):
            errors.append(f"{kind} total of verilator_coverage {totals.get(kind)} differs from the points")
    return totals, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("folders", nargs="+", type=Path)
    arguments = parser.parse_args()

    tests = []
    for folder in arguments.folders:
        tests += read_tests(folder, arguments.out)
    cocotb = [test["name"] for test in tests if any(p.startswith("+cocotb=") for p in test["plusargs"])]
    if cocotb:
        errors.append(f"cocotb tests are not run in coverage: {' '.join(cocotb)}")
    tests = [test for test in tests if test["name"] not in cocotb]

    # One model per testbench and parameter set, its tests run once it is built
    models = {}
    for test in tests:
        models.setdefault(test["model"], []).append(test)
    runs = []
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as run_pool, \
         concurrent.futures.ThreadPoolExecutor(arguments.jobs) as build_pool:
        def build_and_submit(group):
            executable = build(group[0])
            if executable:
                runs.extend(run_pool.submit(run, test, executable, arguments.timeout) for test in group)
        ordered = sorted(models.values(), key=lambda group: -len(group))
        list(build_pool.map(build_and_submit, ordered))
        datas = [future.result() for future in runs]
    datas = [data for data in datas if data]
    if not datas:
        errors.append("no test wrote coverage data")
        return report_end({}, {})
    totals, bins = report(datas, arguments.out)
    return report_end(totals, bins)


def report_end(totals, bins):
    """Prints the figures. A miss of the target is accepted only when
    misses.txt lists it, a figure with the value it must still reach."""
    listed = {(row[0], row[1]) for row in read_table("dv/coverage/misses.txt", 2)}
    floors = {kind: float(value) for kind, value in listed if kind in ("line", "branch")}
    unmet = []
    print()
    for kind in ("line", "branch"):
        hit, total = totals.get(kind, (0, 0))
        figure = percent(hit, total)
        state = "met"
        if figure < TARGET:
            state = "not met"
            if kind in floors and figure >= floors[kind]:
                state += f" (listed in misses.txt at {floors[kind]}%)"
            else:
                unmet.append(kind)
        print(f"{kind:<8} {hit}/{total} = {figure:.1f}%, target {TARGET:.0f}%: {state}")
    for name, count in sorted(bins.items()):
        state = ""
        if not count:
            state = "  not hit" + (" (listed in misses.txt)" if ("bin", name) in listed else "")
            if ("bin", name) not in listed:
                unmet.append(name)
        print(f"cover {name:<44} {count:>8}{state}")
    for error in errors:
        print(f"ERROR {error}")
    if errors:
        return 1
    if unmet:
        print(f"not met and not listed: {' '.join(unmet)}")
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
