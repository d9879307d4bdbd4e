#!/usr/bin/env python3
# =============================================================================
# synth_paths.py
# Worst synthesis paths of each unit
# =============================================================================

import re
import sys
from collections import defaultdict
from pathlib import Path

PATHS_PER_UNIT = 3

ESTIMATE_LINES = {
    "module": re.compile(r"Module (\S+): period ([\d.]+)"),
    "figures": re.compile(r"Figures \(ps, fF\): "),
    "note": re.compile(r"(Times count from the edge|Cells have no names here)"),
    "path": re.compile(r"Path from (\S+) to (\S+): starts at [-\d.]+, arrives at [-\d.]+, "
                       r"is needed at [-\d.]+, slack (-?[\d.]+)$"),
    "columns": re.compile(r"\s+arrival\s+load\s+slew\s+pins\s+cell$"),
    "stage": re.compile(r"\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+\s+\S+ \(.*\)$"),
    "operators": re.compile(r"Operators that were built whole"),
    "operator": re.compile(r"\s+[\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+ bits?, .+$"),
    "comment": re.compile(r"#"),
    "blank": re.compile(r"\s*$"),
}
ENDPOINT = re.compile(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")


def fail(message):
    sys.exit(f"synth_paths: {message}")


def unit_of(name):
    # Flattened names keep the instance path, so the first instance below any
    # generate scope (g_acl.u_acl) is the unit
    levels = name.split(".")[:-1]
    while levels and levels[0].startswith("g_"):
        levels.pop(0)
    return levels[0] if levels else "(top ports and glue)"


def read_estimate(path):
    kinds = defaultdict(int)
    paths = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for kind, pattern in ESTIMATE_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            fail(f"{path}:{number}: line not understood: {line[:120]}")
        kinds[kind] += 1
        if kind == "path":
            paths.append((float(match[3]), match[1], match[2]))
    for kind in ("module", "figures", "path"):
        if not kinds[kind]:
            fail(f"{path}: no '{kind}' section")
    return paths


def read_endpoints(path):
    endpoints = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = ENDPOINT.match(line)
        if not match:
            fail(f"{path}:{number}: line not understood: {line[:120]}")
        endpoints.append((float(match[2]), match[3], match[1]))
    if not endpoints:
        fail(f"{path}: no endpoints")
    return endpoints


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: synth_paths.py SYNTH_DIR")
    folder = Path(sys.argv[1])
    for name in ("estimate.txt", "endpoints.txt"):
        if not (folder / name).is_file():
            fail(f"{folder / name} missing")

    # Latest paths of the layout estimate
    print("Latest paths by the layout estimate (ps)")
    for slack, start, end in sorted(read_estimate(folder / "estimate.txt")):
        print(f"  {slack:9.1f}  {unit_of(end):24s} {start} -> {end}")

    # Worst endpoints of each unit, ideal clocks
    by_unit = defaultdict(list)
    for slack, start, end in read_endpoints(folder / "endpoints.txt"):
        by_unit[unit_of(end)].append((slack, start, end))
    print(f"\nWorst {PATHS_PER_UNIT} endpoints of each unit, ideal clocks and fan-out wires (ps)")
    for unit, paths in sorted(by_unit.items(), key=lambda item: min(item[1])[0]):
        for slack, start, end in sorted(paths)[:PATHS_PER_UNIT]:
            print(f"  {slack:9.1f}  {unit:24s} {start} -> {end}")


if __name__ == "__main__":
    main()
