#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# Sign-off figures of one unit layout
# =============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

NET_LINES = {"routed": re.compile(r"routed_nets (\d+) of (\d+)"),
             "cells": re.compile(r"cells (\d+) macros (\d+)")}
VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
GROUP = re.compile(r"(max_delay/setup|min_delay/hold) group (\S+)")
ENDPOINT_ROW = re.compile(r"\S+ \([^)]*\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((MET|VIOLATED)\)")
HEADER = re.compile(r"Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+|")
WARNING = re.compile(r"\[WARNING [A-Z]+-\d+\]")


def fail(message):
    sys.exit(f"pnr_report: {message}")


def only_folder(root, pattern):
    found = sorted(root.glob(pattern))
    if len(found) != 1:
        fail(f"expected one {pattern} under {root}, found {len(found)}")
    return found[0]


def read_lines(path):
    if not path.is_file():
        fail(f"{path} missing")
    return [line.strip() for line in path.read_text().splitlines()]


def read_nets(path):
    """Each figure of signoff_checks.tcl exactly once, and nothing else"""
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        for name, pattern in NET_LINES.items():
            match = pattern.fullmatch(line)
            if match and name not in figures:
                figures[name] = (int(match[1]), int(match[2]))
                break
        else:
            fail(f"{path}:{number}: line not understood: {line[:120]}")
    for name in NET_LINES:
        if name not in figures:
            fail(f"{path}: no {name} line")
    return figures


def read_violations(path):
    """Count of the router's last iteration"""
    counts = []
    for number, line in enumerate(read_lines(path), 1):
        if "Number of violations" in line:
            match = VIOLATIONS.fullmatch(line)
            if not match:
                fail(f"{path}:{number}: line not understood: {line[:120]}")
            counts.append(int(match[1]))
    if not counts:
        fail(f"{path}: no violation count")
    return counts[-1]


def read_slacks(path):
    """Slacks in ps by path group; No paths found stands for no group"""
    groups = {}
    group = None
    for number, line in enumerate(read_lines(path), 1):
        header, row = GROUP.fullmatch(line), ENDPOINT_ROW.fullmatch(line)
        if header:
            group = groups.setdefault(header[2], [])
        elif row and group is not None:
            group.append(float(row[1]))
        elif WARNING.match(line):
            print(f"{path.name}: {line[:160]}")
        elif not (HEADER.fullmatch(line) or line == "No paths found."):
            fail(f"{path}:{number}: line not understood: {line[:120]}")
    return groups


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_report.py WORK_HOME")
    work = Path(sys.argv[1])
    reports = only_folder(work / "reports", "*/*/*")
    logs = only_folder(work / "logs", "*/*/*")
    failed = []

    # Cells and routed nets
    figures = read_nets(reports / "signoff_nets.rpt")
    cells, macros = figures["cells"]
    routed, nets = figures["routed"]
    print(f"{'cells':16s} {cells}, {macros} macros")
    print(f"{'routed nets':16s} {routed} of {nets}")
    if routed != nets or nets == 0:
        failed.append("unrouted nets")

    # Router DRC
    violations = read_violations(logs / "5_2_route.log")
    print(f"{'router DRC':16s} {violations}")
    if violations:
        failed.append("router DRC")

    # Slack of each corner; the clock's group must be timed
    for corner in CORNERS:
        worst, total = {}, {}
        for kind in ("setup", "hold"):
            base = reports / f"signoff_{corner}_{kind}"
            groups = read_slacks(Path(f"{base}_worst.rpt"))
            if not groups.get("clk"):
                fail(f"{base}_worst.rpt: no path of clk")
            violators = read_slacks(Path(f"{base}_violators.rpt"))
            worst[kind] = min(min(slacks) for slacks in groups.values() if slacks)
            total[kind] = sum(s for slacks in violators.values() for s in slacks if s < 0)
            if worst[kind] < 0:
                failed.append(f"{kind} at {corner}")
        print(f"{corner:16s} WNS {min(worst['setup'], 0):8.1f}  TNS {total['setup']:10.1f}  "
              f"worst setup {worst['setup']:8.1f}  worst hold {worst['hold']:8.1f}  "
              f"hold TNS {total['hold']:8.1f}")

    if failed:
        fail("failed: " + ", ".join(failed))
    print("pass")


if __name__ == "__main__":
    main()
