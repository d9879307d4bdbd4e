#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# Sign-off figures of one unit layout
# =============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

ROUTED = re.compile(r"^routed_nets (\d+) of (\d+)$", re.M)
CELLS = re.compile(r"^cells (\d+) macros (\d+)$", re.M)
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
ENDPOINT_ROW = re.compile(r"(\S+) \([^)]*\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
NO_PATHS = re.compile(r"No paths found\.?$")
HEADER = re.compile(r"((max|min)_delay/(setup|hold) group \S+|Required\s+Actual"
                    r"|Endpoint\s+Delay\s+Delay\s+Slack|-+|)$")
WARNING = re.compile(r"\[WARNING [A-Z]+-\d+\]")


def fail(message):
    sys.exit(f"pnr_report: {message}")


def only_folder(root, pattern):
    found = sorted(root.glob(pattern))
    if len(found) != 1:
        fail(f"expected one {pattern} under {root}, found {len(found)}")
    return found[0]


def read_slacks(path):
    if not path.is_file():
        fail(f"{path} missing")
    slacks = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        match = ENDPOINT_ROW.match(line)
        if match:
            slacks.append(float(match[4]))
        elif WARNING.match(line):
            print(f"{path.name}: {line[:160]}")
        elif not (NO_PATHS.match(line) or HEADER.match(line)):
            fail(f"{path}:{number}: line not understood: {line[:120]}")
    return slacks


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_report.py WORK_HOME")
    work = Path(sys.argv[1])
    reports = only_folder(work / "reports", "*/*/*")
    logs = only_folder(work / "logs", "*/*/*")
    failed = []

    # Routed nets
    nets_file = reports / "signoff_nets.rpt"
    if not nets_file.is_file():
        fail(f"{nets_file} missing")
    text = nets_file.read_text()
    match, size = ROUTED.search(text), CELLS.search(text)
    if not (match and size):
        fail(f"{nets_file}: routed_nets or cells line missing")
    routed, nets = int(match[1]), int(match[2])
    print(f"{'cells':16s} {size[1]}, {size[2]} macros")
    print(f"{'routed nets':16s} {routed} of {nets}")
    if routed != nets or nets == 0:
        failed.append("unrouted nets")

    # Router DRC
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        fail(f"{route_log} missing")
    counts = VIOLATIONS.findall(route_log.read_text())
    if not counts:
        fail(f"{route_log}: no violation count")
    print(f"{'router DRC':16s} {counts[-1]}")
    if int(counts[-1]):
        failed.append("router DRC")

    # Slack of each corner, in ps
    for corner in CORNERS:
        figures = {}
        for kind in ("setup", "hold"):
            base = reports / f"signoff_{corner}_{kind}"
            worst = read_slacks(Path(f"{base}_worst.rpt"))
            if not worst:
                fail(f"{base}_worst.rpt: no timed path")
            violators = read_slacks(Path(f"{base}_violators.rpt"))
            figures[kind] = (min(worst), sum(s for s in violators if s < 0))
            if figures[kind][0] < 0:
                failed.append(f"{kind} at {corner}")
        setup, hold = figures["setup"], figures["hold"]
        print(f"{corner:16s} WNS {min(setup[0], 0):8.1f}  TNS {setup[1]:10.1f}  "
              f"worst setup {setup[0]:8.1f}  worst hold {hold[0]:8.1f}  hold TNS {hold[1]:8.1f}")

    if failed:
        fail("failed: " + ", ".join(failed))
    print("pass")


if __name__ == "__main__":
    main()
