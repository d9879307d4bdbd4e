#!/usr/bin/env python3
# =============================================================================
# coverage.py
# Line and branch coverage of the RTL in Verilator
# =============================================================================

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as element_tree
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
OUT = Path("build/coverage")
TARGET_PCT = 90.0
RESERVED = {"lint", "elab", "synth", "tests", "venv"}

VERILATOR_FLAGS = [
    "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-CFLAGS", "-O1",
]

# Points of these files are never counted
SIMULATION_MODELS = ("rtl/common/macro_models/",)

# Cover points of the top-level test plan, by covergroup and cover point
PLAN_COVER_POINTS = [
    ("outcome_cg", "reason_cp", "Outcome"),
    ("outcome_cg", "status_cp", "Parse status"),
    ("page_cg", "size_cp", "Page size"),
    ("completion_cg", "parts_cp", "Completion split"),
    ("credit_cg", "stall_cp", "Credit stall"),
]
PLAN_COVER_FILE = "dv/env/hep_coverage.svh"

# Solver of randomize(). Verilator's default, z3, managed fewer than four calls
# a second on the RAM testbench's transaction class, so yices is taken when it
# is installed. VERILATOR_SOLVER in the environment takes precedence.
SOLVER = "yices-smt2 --incremental" if shutil.which("yices-smt2") else None

print_lock = threading.Lock()


def say(text=""):
    with print_lock:
        print(text, flush=True)


# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

def read_filelist(path, seen=None):
    """Source files of a file list, following -f, in order."""
    seen = set() if seen is None else seen
    files = []
    for raw in Path(path).read_text().splitlines():
        words = raw.split("//")[0].split()
        index = 0
        while index < len(words):
            word = words[index]
            if word in ("-f", "-F"):
                nested = words[index + 1]
                if nested not in seen:
                    seen.add(nested)
                    files += read_filelist(nested, seen)
                index += 2
                continue
            if not word.startswith(("+", "-")):
                files.append(os.path.normpath(word))
            index += 1
    return files


def design_units(filelist):
    """Unit name of every design file, one unit per entry of the top file list."""
    units = {}
    order = []
    for raw in Path(filelist).read_text().splitlines():
        words = raw.split("//")[0].split()
        if not words:
            continue
        if words[0] in ("-f", "-F"):
            name = Path(words[1]).stem
            files = read_filelist(words[1])
        elif words[0].startswith(("+", "-")):
            continue
        else:
            name = Path(words[0]).stem
            files = [os.path.normpath(words[0])]
        name = name[4:] if name.startswith("hep_") else name
        order.append(name)
        for file in files:
            units.setdefault(file, name)
    return units, order


# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------

def read_tests(directory, errors, names):
    tests = []
    listing = directory / "tests.txt"
    if not listing.is_file() or not (directory / "sim.f").is_file():
        errors.append(f"{directory}: needs tests.txt and sim.f")
        return tests
    for number, raw in enumerate(listing.read_text().splitlines(), 1):
        fields = raw.split()
        if not fields or fields[0].startswith("#"):
            continue
        where = f"{listing}:{number}"
        if len(fields) < 3 or not re.fullmatch(r"\w+", fields[0]) or not fields[2].isdigit():
            errors.append(f"{where}: expected NAME TOP SEED [xfail] [options]")
            continue
        name, top, seed = fields[:3]
        if name in names or name in RESERVED:
            errors.append(f"{where}: test name {name} is taken")
            continue
        names.add(name)
        options = fields[3:]
        xfail = bool(options) and options[0] == "xfail"
        if xfail:
            options = options[1:]
        bad = [option for option in options if not option.startswith(("+", "-G"))]
        if bad:
            errors.append(f"{where}: option {bad[0]} is neither +plusarg nor -GNAME=VALUE")
            continue
        tests.append({
            "dir": str(directory), "name": name, "top": top, "seed": seed, "xfail": xfail,
            "params": sorted(option for option in options if option.startswith("-G")),
            "plusargs": [option for option in options if option.startswith("+")],
        })
    return tests


def build_name(top, params, cocotb):
    parts = [top] + [param[2:].replace("=", "_") for param in params]
    return "__".join(parts) + ("__vpi" if cocotb else "")


# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------

def cocotb_config(python, *arguments):
    return subprocess.run([python, "-m", "cocotb_tools.config", *arguments], check=True,
                          capture_output=True, text=True).stdout.strip()


def python_binary():
    local = ROOT / "build/venv/bin/python"
    return str(local) if local.exists() else "python3"


def build(job, build_jobs):
    """Verilate and compile one testbench; returns the executable or None."""
    mdir = Path(job["mdir"])
    mdir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--top-module", job["top"], "-f", job["filelist"],
               *VERILATOR_FLAGS, *job["params"], "--Mdir", str(mdir), "-j", str(build_jobs)]
    if job["cocotb"]:
        python = python_binary()
        library = cocotb_config(python, "--lib-dir")
        main = Path(cocotb_config(python, "--share")) / "lib/verilator/verilator.cpp"
        command += ["--cc", "--exe", "--build", "--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", "Vtop",
                    "--timescale", "1ns/1ps",
                    "-LDFLAGS", f"-Wl,-rpath,{library} -L{library} -lcocotbvpi_verilator",
                    str(main)]
        executable = mdir / "Vtop"
    else:
        command += ["--binary"]
        executable = mdir / f"V{job['top']}"
    start = time.time()
    with open(mdir / "build.log", "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    job["build_seconds"] = round(time.time() - start)
    if status != 0 or not executable.exists():
        job["build_error"] = first_error(mdir / "build.log") or f"verilator exit {status}"
        say(f"BUILD FAILED {job['mdir']} ({job['build_seconds']} s): {job['build_error']}")
        return None
    say(f"built        {job['mdir']} ({job['build_seconds']} s)")
    return executable


def first_error(log):
    for line in Path(log).read_text(errors="replace").splitlines():
        if line.startswith("%Error") or " error: " in line:
            return line.strip()[:300]
    return ""


def cocotb_environment(test, out):
    python = python_binary()
    module = next(arg.split("=", 1)[1] for arg in test["plusargs"] if arg.startswith("+cocotb="))
    environment = dict(os.environ)
    environment.update({
        "COCOTB_TEST_MODULES": module,
        "COCOTB_TOPLEVEL": test["top"],
        "COCOTB_RANDOM_SEED": test["seed"],
        "COCOTB_RESULTS_FILE": str(ROOT / out / "results.xml"),
        "PYGPI_PYTHON_BIN": python,
        "GPI_USERS": cocotb_config(python, "--libpython") + ";"
                     + cocotb_config(python, "--pygpi-entry-point"),
        "PYTHONPATH": os.pathsep.join(filter(None, [str(ROOT / test["dir"]), str(ROOT),
                                                    os.environ.get("PYTHONPATH", "")])),
    })
    return environment


def cocotb_verdict(results):
    try:
        cases = list(element_tree.parse(results).getroot().iter("testcase"))
    except (OSError, element_tree.ParseError) as error:
        return f"no cocotb results ({error})"
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    if not cases or failed:
        return f"cocotb ran {len(cases)} tests, failed {failed}"
    return ""


def run(test, executable, timeout):
    out = Path(test["out"])
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    data = out / "coverage.dat"
    log = out / "sim.log"
    cocotb = any(arg.startswith("+cocotb=") for arg in test["plusargs"])
    plusargs = [arg for arg in test["plusargs"] if not arg.startswith("+cocotb=")]
    command = [str(executable), f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}", *plusargs]
    environment = cocotb_environment(test, out) if cocotb else dict(os.environ)
    solvers = [None]
    if SOLVER and "VERILATOR_SOLVER" not in environment:
        solvers = [SOLVER, None]
    start = time.time()
    for solver in solvers:
        if solver:
            environment["VERILATOR_SOLVER"] = solver
        elif len(solvers) > 1:
            environment.pop("VERILATOR_SOLVER")
        status = 0
        with open(log, "w") as handle:
            try:
                status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                        env=environment, timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                status = "timeout"
        text = log.read_text(errors="replace")
        # yices rejects some of Verilator's queries, so such a run is repeated with z3
        if not re.search(r"Solver (did not answer|died)", text):
            break
    test["solver"] = environment.get("VERILATOR_SOLVER", "z3 --in")
    seconds = round(time.time() - start)
    reason = ""
    if status == "timeout":
        reason = f"stopped after {timeout} s"
    elif status != 0:
        reason = f"exit {status}"
    elif re.search(r"^\s*(\[\d+\]\s*)?%(Error|Fatal)", text, re.M):
        reason = "error in log"
    elif cocotb:
        reason = cocotb_verdict(out / "results.xml")
    elif "TEST FAILED" in text:
        reason = "TEST FAILED in log"
    elif not re.search(r"^TEST PASSED", text, re.M):
        reason = "no TEST PASSED line"
    if not reason and not data.exists():
        reason = "no coverage data written"
    passed = not reason
    verdict = {(False, True): "PASS", (False, False): "FAIL",
               (True, False): "XFAIL", (True, True): "XPASS"}[(test["xfail"], passed)]
    test.update(verdict=verdict, reason=reason, seconds=seconds,
                data=str(data) if passed else "", log=str(log))
    (out / "result.json").write_text(json.dumps(
        {key: test[key] for key in ("verdict", "reason", "seconds", "data", "log", "solver")}))
    say(f"{verdict:<5} {test['name']:<28} {seconds:>5} s{'  (' + reason + ', ' + str(log) + ')' if reason else ''}")


def design_points(designs, filelist, checkers, top, jobs):
    """Every line and branch point of the shipped builds, with no counts.

    The design is only verilated, not compiled, and the points are read from
    the generated C++. Files that no test reaches still count that way.
    """
    variants = []
    for index, params in enumerate(designs):
        for macros in (False, True):
            name = f"design_{index}{'_macros' if macros else ''}"
            command = ["verilator", "--cc", "--top-module", top, "-f", filelist,
                       "--coverage-line", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                       *[f"-G{param}" for param in params.split()],
                       "--Mdir", str(OUT / "design" / name)]
            if macros:
                command[2:2] = ["+define+HEP_MACROS", "-f", "rtl/common/macro_models/macro_models.f"]
            variants.append((name, params + (" HEP_MACROS" if macros else ""), command))

    insert = re.compile(r'__vlCoverInsert\([^;]*?,\s*"([^"]*)",\s*(\d+),\s*(\d+),\s*"[^"]*",'
                        r'\s*"([^"/]*)/[^"]*",\s*"([^"]*)",\s*"([^"]*)"')

    def one(variant):
        name, label, command = variant
        mdir = OUT / "design" / name
        mdir.mkdir(parents=True, exist_ok=True)
        with open(mdir / "verilate.log", "w") as log:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
        if status != 0:
            return label, None, first_error(mdir / "verilate.log")
        points = {}
        for source in sorted(mdir.glob("*.cpp")):
            for text in source.read_text(errors="replace").splitlines():
                if "->__vlCoverInsert(" not in text:
                    continue
                match = insert.search(text)
                if not match:
                    return label, None, f"unparsed coverage point in {source}: {text.strip()[:120]}"
                file, line, column, page, comment, span = match.groups()
                points[(os.path.normpath(file), int(line), int(column), page, comment)] = span
        if not points:
            return label, None, f"no coverage points read from {mdir}"
        return label, points, ""

    with concurrent.futures.ThreadPoolExecutor(max(1, jobs)) as pool:
        return list(pool.map(one, variants))


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def read_data(path):
    """Points of a coverage data file as {key: (count, fields)}."""
    points = {}
    for raw in Path(path).read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise ValueError(f"{path}: unparsed line {raw[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        points[match.group(1)] = (int(match.group(2)), fields)
    return points


def merge(files, target):
    target.parent.mkdir(parents=True, exist_ok=True)
    if target.exists():
        target.unlink()
    if not files:
        return False
    subprocess.run(["verilator_coverage", "--write", str(target), *files], check=True,
                   stdout=subprocess.DEVNULL)
    return True


def read_exclusions(path, errors):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = raw.split(None, 3)
        where = f"{path}:{number}"
        if len(fields) < 4 or not fields[3].strip():
            errors.append(f"{where}: expected FILE LINES KIND REASON")
            continue
        file, lines, kind, reason = fields
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
        if not match or kind not in ("line", "branch", "all"):
            errors.append(f"{where}: LINES is N or N-M and KIND is line, branch or all")
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        exclusions.append({"where": where, "file": os.path.normpath(file), "first": first,
                           "last": last, "kind": kind, "reason": reason.strip(),
                           "points": 0, "hit": 0})
    return exclusions


def excluded_by(exclusions, key):
    file, line, _, page, _ = key
    kind = "line" if page == "v_line" else "branch"
    for exclusion in exclusions:
        if (exclusion["file"] == file and exclusion["first"] <= line <= exclusion["last"]
                and exclusion["kind"] in (kind, "all")):
            return exclusion
    return None


def shown(count):
    return "absent" if count is None else str(count)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "  n/a"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage in Verilator")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--top", default="hep_top")
    parser.add_argument("--filelist", default="rtl/hep.f")
    parser.add_argument("--checkers", default="rtl/hep_sva.f")
    parser.add_argument("--design", action="append", default=[],
                        help="parameters of one shipped build, as 'NAME=VALUE ...'")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--timeout", type=int,
                        default=int(os.environ.get("HEP_COVERAGE_TIMEOUT", "1800")))
    parser.add_argument("--xfail", action="store_true",
                        help="also build and run xfail tests, whose coverage is never counted")
    parser.add_argument("--report-only", action="store_true",
                        help="build and run nothing, report the runs already in the build folder")
    parser.add_argument("dirs", nargs="*")
    arguments = parser.parse_args()
    os.chdir(ROOT)
    started = time.time()
    errors = []
    sources = source_times()

    # Tests and builds
    if arguments.dirs:
        directories = [Path(directory.rstrip("/")) for directory in arguments.dirs]
    else:
        directories = sorted(path.parent for path in Path("dv").rglob("tests.txt"))
    names = set()
    tests = []
    for directory in directories:
        tests += read_tests(directory, errors, names)
    exclusions = read_exclusions(arguments.exclusions, errors)
    if errors:
        for error in errors:
            say(f"coverage.py: {error}")
        return 1
    if not tests:
        say("coverage.py: no test found")
        return 1

    builds = {}
    for test in tests:
        if test["xfail"] and not arguments.xfail:
            test.update(verdict="XFAIL", reason="not run", seconds=0, data="", log="")
            continue
        cocotb = any(arg.startswith("+cocotb=") for arg in test["plusargs"])
        relative = Path(test["dir"]).relative_to("dv") if test["dir"].startswith("dv/") else Path(test["dir"])
        mdir = OUT / relative / build_name(test["top"], test["params"], cocotb)
        test["out"] = str(OUT / relative / "runs" / test["name"])
        job = builds.setdefault(str(mdir), {
            "mdir": str(mdir), "top": test["top"], "params": test["params"], "cocotb": cocotb,
            "filelist": str(Path(test["dir"]) / "sim.f"), "tests": []})
        job["tests"].append(test)
    say(f"{len(tests)} tests in {len(directories)} folders, {len(builds)} builds, {arguments.jobs} jobs")

    # Testbenches of the whole design take far longer to compile, so the
    # smallest file lists are built first and the big ones never hold up the rest
    build_jobs = 2
    build_pool = concurrent.futures.ThreadPoolExecutor(max(1, arguments.jobs))
    test_pool = concurrent.futures.ThreadPoolExecutor(max(1, arguments.jobs))
    runs = []
    runs_lock = threading.Lock()

    def start_tests(job, future):
        if arguments.report_only:
            for test in job["tests"]:
                recorded = Path(test["out"]) / "result.json"
                if recorded.exists():
                    test.update(json.loads(recorded.read_text()))
                else:
                    test.update(verdict="XFAIL" if test["xfail"] else "FAIL", reason="no recorded run",
                                seconds=0, data="", log="")
            return
        executable = future.result()
        for test in job["tests"]:
            if executable is None:
                test.update(verdict="XFAIL" if test["xfail"] else "FAIL",
                            reason=f"build failed: {job['build_error']}", seconds=0, data="",
                            log=str(Path(job["mdir"]) / "build.log"), solver="")
                Path(test["out"]).mkdir(parents=True, exist_ok=True)
                (Path(test["out"]) / "result.json").write_text(json.dumps(
                    {key: test[key] for key in ("verdict", "reason", "seconds", "data", "log", "solver")}))
                continue
            with runs_lock:
                runs.append(test_pool.submit(run, test, executable, arguments.timeout))

    design_future = build_pool.submit(design_points, arguments.design or [""], arguments.filelist,
                                      arguments.checkers, arguments.top, 2)
    build_futures = []
    for job in sorted(builds.values(), key=lambda job: len(read_filelist(job["filelist"]))):
        future = build_pool.submit(lambda job: None if arguments.report_only else build(job, build_jobs), job)
        future.add_done_callback(lambda done, job=job: start_tests(job, done))
        build_futures.append(future)
    concurrent.futures.wait(build_futures)
    design_results = design_future.result()
    build_pool.shutdown()
    while True:
        with runs_lock:
            pending = [future for future in runs if not future.done()]
        if not pending:
            break
        concurrent.futures.wait(pending)
    for future in runs:
        future.result()
    test_pool.shutdown()

    # Merge the runs of passing tests without xfail
    failures = [test for test in tests if test["verdict"] == "FAIL"]
    contributing = [test for test in tests if test["verdict"] == "PASS"]
    by_dir = defaultdict(list)
    for test in contributing:
        by_dir[test["dir"]].append(test["data"])
    for directory, files in by_dir.items():
        merge(files, OUT / "merged" / Path(directory).relative_to("dv") / "coverage.dat")
    total_data = OUT / "coverage.dat"
    merge([test["data"] for test in contributing], total_data)
    xfail_data = OUT / "xfail_coverage.dat"
    merge([str(Path(test["log"]).parent / "coverage.dat") for test in tests
           if test["xfail"] and test["log"] and (Path(test["log"]).parent / "coverage.dat").exists()],
          xfail_data)

    # Design files and their units
    units, unit_order = design_units(arguments.filelist)
    checker_files = set(read_filelist(arguments.checkers))
    design_files = {file: unit for file, unit in units.items()
                    if file not in checker_files and not file.startswith(SIMULATION_MODELS)}
    outside = sorted(str(path) for path in Path("rtl").rglob("*.sv")
                     if str(path) not in design_files and str(path) not in checker_files
                     and not str(path).startswith(SIMULATION_MODELS))

    # Points of the RTL: those of the shipped builds, and any a test adds
    points = {}
    design_errors = []
    for label, found, error in design_results:
        if found is None:
            design_errors.append(f"design build '{label}' failed: {error}")
            continue
        for key in found:
            if key[0] in design_files and key[3] in ("v_line", "v_branch"):
                points.setdefault(key, 0)
    measured = read_data(total_data) if total_data.exists() else {}
    for count, fields in measured.values():
        file = os.path.normpath(fields.get("f", ""))
        page = fields.get("page", "").split("/")[0]
        if file not in design_files or page not in ("v_line", "v_branch"):
            continue
        key = (file, int(fields["l"]), int(fields["n"]), page, fields.get("o", ""))
        points[key] = points.get(key, 0) + count

    # Exclusions
    for key, count in points.items():
        exclusion = excluded_by(exclusions, key)
        if exclusion:
            exclusion["points"] += 1
            exclusion["hit"] += count > 0
    stale = [exclusion for exclusion in exclusions if exclusion["points"] == 0]

    # Figures per unit
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = defaultdict(list)
    for key, count in sorted(points.items()):
        if excluded_by(exclusions, key):
            continue
        kind = "line" if key[3] == "v_line" else "branch"
        for row in (design_files[key[0]], "total"):
            table[row][kind][1] += 1
            table[row][kind][0] += count > 0
        if count == 0:
            missed[key[0]].append(f"{key[1]}:{key[2]} {kind} {key[4]}")

    # Cover points of the test plan
    plan = plan_cover_points(read_data(total_data) if total_data.exists() else {})
    plan_xfail = plan_cover_points(read_data(xfail_data) if xfail_data.exists() else {})

    # Report
    lines = []
    lines.append("")
    lines.append("Tests")
    for test in tests:
        lines.append(f"  {test['verdict']:<5} {test['dir']:<24} {test['name']:<26} {test['seconds']:>5} s"
                     + (f"  {test['reason']}" if test["reason"] else ""))
    lines.append("")
    lines.append(f"{'Unit':<16} {'Lines':>15} {'%':>6} {'Branches':>15} {'%':>6}")
    for unit in unit_order + ["total"]:
        if unit not in table:
            if unit != "total" and any(value == unit for value in design_files.values()):
                lines.append(f"{unit:<16} {'no points':>15}")
            continue
        line_hit, line_all = table[unit]["line"]
        branch_hit, branch_all = table[unit]["branch"]
        lines.append(f"{unit:<16} {line_hit:>7}/{line_all:<7} {percent(line_hit, line_all):>6} "
                     f"{branch_hit:>7}/{branch_all:<7} {percent(branch_hit, branch_all):>6}")
    lines.append("")
    lines.append("Exclusions")
    for exclusion in exclusions:
        lines.append(f"  {exclusion['where']}: {exclusion['points']} points, {exclusion['hit']} hit")
    lines.append("")
    lines.append("Cover points of the test plan, hits in passing tests and in xfail runs (not counted)")
    for (group, point, title), bins in plan.items():
        xfail_bins = plan_xfail[(group, point, title)]
        for name, count in bins.items():
            lines.append(f"  {title:<18} {name:<14} {shown(count):>8} {shown(xfail_bins.get(name)):>8}")
    lines.append("  (absent: the bin is in no data file)")
    if outside:
        lines.append("")
        lines.append("RTL files in no file list, not counted")
        lines += [f"  {file}" for file in outside]
    say("\n".join(lines))

    summary = {
        "tests": tests, "table": table, "exclusions": exclusions,
        "plan": {f"{group}.{point}": bins for (group, point, _), bins in plan.items()},
        "plan_xfail": {f"{group}.{point}": bins for (group, point, _), bins in plan_xfail.items()},
        "outside": outside, "seconds": round(time.time() - started),
    }
    (OUT / "summary.json").write_text(json.dumps(summary, indent=1, default=str))
    with open(OUT / "missed.txt", "w") as handle:
        for file in sorted(missed):
            handle.write(f"{file}\n" + "".join(f"  {item}\n" for item in missed[file]))
    (OUT / "report.txt").write_text("\n".join(lines) + "\n")

    # Verdict
    status = 0
    changed = [file for file, stamp in source_times().items() if sources.get(file) != stamp]
    if changed and not arguments.report_only:
        say(f"coverage.py: {len(changed)} source files changed during the run, "
            f"so builds and points may not match (first: {changed[0]})")
        status = 1
    total = table["total"]
    for error in design_errors:
        say(f"coverage.py: {error}")
        status = 1
    for exclusion in stale:
        say(f"coverage.py: {exclusion['where']}: exclusion matches no point")
        status = 1
    for test in failures:
        say(f"coverage.py: {test['dir']}/{test['name']} cannot contribute: {test['reason']}")
        status = 1
    for test in tests:
        if test["verdict"] == "XPASS":
            say(f"coverage.py: XPASS {test['dir']}/{test['name']}, not counted while its xfail mark stays")
    say("")
    say(f"{len(contributing)} tests contribute, {len(failures)} failed, "
        f"{sum(test['xfail'] for test in tests)} xfail not counted, {round(time.time() - started)} s")
    short = [kind for kind in ("line", "branch")
             if not total[kind][1] or 100.0 * total[kind][0] / total[kind][1] < TARGET_PCT]
    if short:
        say(f"coverage.py: {' and '.join(short)} coverage below the {TARGET_PCT:.0f}% target")
        status = status or 2
    bins = [count for point in plan.values() for count in point.values()]
    if not bins or not all(bins):
        say(f"coverage.py: {sum(not count for count in bins)} of {len(bins)} bins of the test plan not hit")
        status = status or 2
    return status


def source_times():
    """Modification times of the sources, to find a tree that changed during a run."""
    return {str(path): path.stat().st_mtime_ns for folder in ("rtl", "dv")
            for path in Path(folder).rglob("*") if path.is_file()}


def plan_cover_points(data):
    """Hit counts of the plan's bins, read from the covergroup points of a data file."""
    declared = bins_declared(PLAN_COVER_FILE)
    result = {}
    for group, point, title in PLAN_COVER_POINTS:
        result[(group, point, title)] = {name: None for name in declared.get((group, point), [])}
    for count, fields in data.values():
        if fields.get("t") != "covergroup" or os.path.normpath(fields.get("f", "")) != PLAN_COVER_FILE:
            continue
        for (group, point, title), bins in result.items():
            for name in bins:
                if re.search(rf"(^|[._]){group}\.{point}\.{name}$", fields.get("h", "")):
                    bins[name] = (bins[name] or 0) + count
    return result


def bins_declared(path):
    """Bin names of each cover point, in the order of the source."""
    declared = {}
    group = point = None
    for raw in Path(path).read_text().splitlines():
        match = re.match(r"\s*covergroup\s+(\w+)", raw)
        if match:
            group = match.group(1)
        match = re.match(r"\s*(\w+)\s*:\s*coverpoint", raw)
        if match:
            point = match.group(1)
            declared[(group, point)] = []
        match = re.match(r"\s*bins\s+(\w+)", raw)
        if match and group and point:
            declared[(group, point)].append(match.group(1))
    return declared


if __name__ == "__main__":
    sys.exit(main())
