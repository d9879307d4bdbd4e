#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and plan coverage in Verilator
# =============================================================================

import argparse
import os
import queue
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

TARGET = 90.0
PLAN = "dv/env/hep_coverage.svh"
FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
         "-Wno-fatal", "-Wno-lint", "-Wno-style", "dv/coverage/coverage.vlt"]

# The coverage set-up function holds one call per point, so the code that
# runs once is built without optimisation
OPTIMISE = {"OPT_SLOW": "-O0", "OPT_FAST": "-O1", "OPT_GLOBAL": "-O1"}

# A testbench whose tasks are inlined at many calls can leave one coroutine of
# half a million lines, which gcc does not finish at -O1 in half an hour. Such
# a file is built at -O0 and without the precompiled header of -O1.
LARGE_FILE = 8 << 20

# yices answers randomize() faster than z3 but rejects some queries, and a run
# that it rejects is repeated with z3
SOLVERS = (["yices-smt2 --incremental"] if shutil.which("yices-smt2") else []) + ["z3 --in"]

errors = []
printing = threading.Lock()


def say(text):
    with printing:
        print(text, flush=True)


def execute(command, log, timeout=None, env=None):
    """Exit status and processor seconds of a command and its children."""
    stopped = []
    with open(log, "w") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT, env=env)
        timer = threading.Timer(timeout or 1e9, lambda: stopped.append(process.kill()))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return f"stopped after {timeout} s" if stopped else process.returncode, usage.ru_utime + usage.ru_stime


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def read_rows(path, fields):
    """Rows of a list file, each with at least FIELDS words and a reason."""
    rows = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split(None, fields)
        if not words or words[0].startswith("#"):
            continue
        if len(words) <= fields:
            errors.append(f"{path}:{number}: a reason is missing")
            continue
        rows[tuple(words[:fields])] = f"{path}:{number}"
    return rows


def read_tests(folders, out, skipped_list):
    skipped = {name for (name,) in read_rows(skipped_list, 1)}
    tests = []
    for folder in folders:
        for line in (folder / "tests.txt").read_text().splitlines():
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            name, top, seed, options = words[0], words[1], words[2], words[3:]
            if name in skipped or "xfail" in options:
                skipped.discard(name)
                continue
            params = sorted(word for word in options if word.startswith("-G"))
            model = out / "models" / folder.name / "_".join([top] + [p[2:] for p in params])
            tests.append({"name": name, "top": top, "seed": seed, "folder": folder, "params": params,
                          "model": model, "out": out / "runs" / name,
                          "plusargs": [word for word in options if word.startswith("+")]})
    for name in skipped:
        errors.append(f"{skipped_list}: no test {name}")

    # One model for each testbench, with no override where a test has none,
    # otherwise with the overrides of its first test
    chosen = {}
    for test in sorted(tests, key=lambda test: bool(test["params"])):
        chosen.setdefault((test["folder"], test["top"]), test["model"])
    for test in tests:
        if test["model"] != chosen[test["folder"], test["top"]]:
            say(f"left out {test['name']}, another parameter set of {test['top']}")
    return [test for test in tests if test["model"] == chosen[test["folder"], test["top"]]]


# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------

def build(test, jobs, runtime):
    model, prefix = test["model"], f"V{test['top']}"
    shutil.rmtree(model, ignore_errors=True)
    model.mkdir(parents=True)
    start = time.time()
    status, processor = execute(["verilator", *FLAGS, "--top-module", test["top"],
                                 "-f", str(test["folder"] / "sim.f"), *test["params"],
                                 "--Mdir", str(model)], model / "verilate.log")
    large = [path.stem for path in model.glob("*.cpp") if path.stat().st_size > LARGE_FILE]
    (model / "coverage.mk").write_text(
        f"include {prefix}.mk\n" + "".join(f"{name} = {value}\n" for name, value in OPTIMISE.items()) +
        "".join(f"{name}.o: OPT_FAST = -O0\n{name}.o: VK_PCH_I_FAST = -include {prefix}__pch.h\n"
                for name in large))

    # The runtime library objects are the same for every model, so each model
    # takes those built by an earlier one. They are copied after the make file
    # is written, because make rebuilds those older than it.
    for library in runtime.glob("verilated*.o"):
        shutil.copy(library, model)
    if not status:
        status, compile = execute(["make", "-C", str(model), "-f", "coverage.mk", "-j", str(jobs)],
                                  model / "build.log")
        processor += compile
    executable = model / prefix
    if status or not executable.is_file():
        errors.append(f"build of {model} failed, see its verilate.log and build.log")
        return None
    for library in model.glob("verilated*.o"):
        if not (runtime / library.name).exists():
            part = runtime / f"{library.name}.{threading.get_ident()}"
            shutil.copy(library, part)
            os.replace(part, runtime / library.name)
    say(f"built {model} in {time.time() - start:.0f} s, {processor:.0f} s of processor time" +
        "".join(f", {name}.cpp at -O0" for name in large))
    return executable.resolve()


def run(test, executable, timeout):
    out = test["out"]
    out.mkdir(parents=True, exist_ok=True)
    data = (out / "coverage.dat").resolve()
    data.unlink(missing_ok=True)

    # Every run starts from zeros, because Verilator would otherwise draw a
    # random start for the testbench too. Random starts run in the simulator.
    command = [str(executable), f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+0",
               f"+verilator+coverage+file+{data}", *test["plusargs"]]
    start = time.time()
    for solver in SOLVERS:
        status, _ = execute(command, out / "sim.log", timeout, dict(os.environ, VERILATOR_SOLVER=solver))
        text = (out / "sim.log").read_text(errors="replace")
        if not re.search(r"Solver (did not answer|died)", text):
            break
    passed = (status == 0 and re.search(r"^TEST PASSED", text, re.M) and "TEST FAILED" not in text
              and not re.search(r"%(Error|Fatal)", text) and data.is_file())
    say(f"{'PASS' if passed else 'FAIL':<5} {test['name']:<28} {time.time() - start:5.0f} s")
    if not passed:
        errors.append(f"{test['name']} failed (exit {status}), see {out}/sim.log")
    return data if passed else None


def run_all(tests, jobs, timeout, out):
    """Top-level model alone with every job, then its runs ahead of the other builds."""
    runtime = out / "runtime"
    shutil.rmtree(runtime, ignore_errors=True)
    runtime.mkdir(parents=True)
    models = {}
    for test in tests:
        models.setdefault(test["model"], []).append(test)
    tasks = queue.PriorityQueue()
    top_built = threading.Event()
    datas = []

    def build_and_queue(group, jobs):
        executable = build(group[0], jobs, runtime)
        top_built.set()

        # Runs with a higher cycle limit are likely to be longer, so go first
        for test in group if executable else []:
            limit = max([int(word.split("=")[1]) for word in test["plusargs"]
                         if word.startswith("+WATCHDOG=")] or [0])
            tasks.put((1, -limit, test["name"], lambda test=test: datas.append(run(test, executable, timeout))))

    for number, group in enumerate(sorted(models.values(), key=len, reverse=True)):
        tasks.put((2 if number else 0, number, "", lambda group=group, number=number:
                   build_and_queue(group, 1 if number else jobs)))

    def work(first):
        if not first:
            top_built.wait()
        while True:
            try:
                tasks.get()[3]()
            except Exception as error:
                errors.append(f"task stopped: {error!r}")
                top_built.set()
            tasks.task_done()

    for number in range(jobs):
        threading.Thread(target=work, args=(number == 0,), daemon=True).start()
    tasks.join()
    return [data for data in datas if data]


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def tool(*arguments):
    result = subprocess.run(["verilator_coverage", *arguments], capture_output=True, text=True)
    if result.returncode:
        errors.append(f"verilator_coverage {arguments[0]} failed: {result.stderr.strip()[:300]}")
    return result.stdout


def design_files():
    files, lists = set(), ["rtl/hep.f"]
    while lists:
        for line in Path(lists.pop()).read_text().splitlines():
            words = line.split("//")[0].split()
            if words[:1] == ["-f"]:
                lists.append(words[1])
            elif words and not words[0].startswith(("+", "-")):
                files.add(words[0])
    return files


def points(path):
    lines = Path(path).read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        errors.append(f"{path} is not a coverage data file")
        return
    for line in lines[1:]:
        match = re.fullmatch(r"C '\x01(.*)' (\d+)", line)
        if not match:
            errors.append(f"{path}: unparsed line {line[:80]!r}")
            continue
        words = re.split("[\x01\x02]", match.group(1))
        yield dict(zip(words[0::2], words[1::2])), int(match.group(2))


def report(datas, out):
    merged = out / "merged.dat"
    tool("--write", str(merged), *map(str, datas))
    design = design_files()
    exclusions = read_rows("dv/coverage/exclusions.txt", 2)
    used = set()

    # Each source point counts once, whatever its instances and parameters
    counts, bins = {}, {}
    for fields, count in points(merged):
        if fields.get("t") == "covergroup" and fields.get("f") == PLAN:
            name = fields.get("h", "").removeprefix("__vlAnonCG_")
            if name.count(".") != 2:
                errors.append(f"cover point {name!r} is not named group.point.bin")
            bins[name] = bins.get(name, 0) + count
            continue
        if fields.get("t") not in ("line", "branch") or fields.get("f") not in design:
            continue
        where = [row for row in exclusions if row[0] == fields["f"] and
                 int(row[1].split("-")[0]) <= int(fields["l"]) <= int(row[1].split("-")[-1])]
        if where:
            used.add(where[0])
            continue
        fields.pop("h")
        fields["page"] = fields["page"].split("__")[0]
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
        counts[key] = counts.get(key, 0) + count
    for row in exclusions.keys() - used:
        errors.append(f"{exclusions[row]}: the exclusion matches no point")
    reached = {re.search("\x01f\x02([^\x01]*)", key).group(1) for key in counts}
    for file in sorted(design - reached):
        if re.search(r"^\s*always", Path(file).read_text(), re.M):
            say(f"no point in {file}")

    counted = out / "design.dat"
    counted.write_text("# SystemC::Coverage-3\n" + "".join(f"C '{key}' {count}\n"
                                                           for key, count in sorted(counts.items())))
    shutil.rmtree(out / "annotated", ignore_errors=True)
    tool("--annotate", str(out / "annotated"), "--annotate-min", "1", str(counted))
    figures = {}
    for line in tool("--report", "summary", str(counted)).splitlines()[1:]:
        match = re.fullmatch(r"\s*(\w+)\s*: +[\d.]+% \(\s*(\d+)/\s*(\d+)\)", line)
        if not match:
            errors.append(f"unparsed summary line {line!r}")
        elif match.group(1) in ("line", "branch"):
            figures[match.group(1)] = int(match.group(2)), int(match.group(3))
    return figures, bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--skipped", default="dv/coverage/skipped.txt")
    parser.add_argument("-k", "--match", help="run only the tests whose name this expression finds")
    parser.add_argument("folders", nargs="+", type=Path)
    arguments = parser.parse_args()
    start = time.time()
    arguments.out.mkdir(parents=True, exist_ok=True)
    tests = read_tests(arguments.folders, arguments.out, arguments.skipped)
    if arguments.match:
        tests = [test for test in tests if re.search(arguments.match, test["name"])]
    datas = run_all(tests, arguments.jobs, arguments.timeout, arguments.out)
    figures, bins = report(datas, arguments.out) if datas else ({}, {})

    print()
    for kind in ("line", "branch"):
        if kind not in figures:
            errors.append(f"no {kind} figure in the summary report")
            continue
        hit, total = figures[kind]
        print(f"{kind:<18} {hit:>5}/{total:<5} {100.0 * hit / total:5.1f}%, target {TARGET:.0f}%")
        if 100.0 * hit < TARGET * total:
            errors.append(f"{kind} coverage {100.0 * hit / total:.1f}% is under {TARGET:.0f}%")
    groups = {}
    for name, count in bins.items():
        group = groups.setdefault(name.split(".")[0], [0, 0])
        group[0] += count > 0
        group[1] += 1
    for group, (hit, total) in sorted(groups.items()):
        print(f"{group:<18} {hit:>5}/{total:<5} bins hit")
    hit = sum(count > 0 for count in bins.values())
    print(f"{'plan':<18} {hit:>5}/{len(bins):<5} bins hit")
    if not bins:
        errors.append(f"no cover point of {PLAN} in the data")
    with open(arguments.out / "bins_missed.txt", "w") as missed:
        missed.writelines(f"{name}\n" for name, count in sorted(bins.items()) if not count)

    children = os.times()
    print(f"{len(datas)} of {len(tests)} tests counted in {time.time() - start:.0f} s, "
          f"{children.children_user + children.children_system:.0f} s of processor time")
    for error in errors:
        print(f"ERROR {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
