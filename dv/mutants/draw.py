#!/usr/bin/env python3
# =============================================================================
# draw.py : draws the mutant lines and their faults
# =============================================================================
"""Draws one-line RTL faults into dv/mutants/table.csv.

Run from the repository root: python3 dv/mutants/draw.py [--dry-run]

Rows already in the table are kept as they are. The script only adds rows,
up to the share of each unit and class that the current RTL gives, until the
table holds TOTAL rows, half of them control.
"""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
from pathlib import Path

# =============================================================================
# Settings
# =============================================================================

TOTAL = 30
RANDOM_SOURCE = Path("dv/mutants/random_source.bin")
TABLE = Path("dv/mutants/table.csv")
TABLE_NOTE = "# Deliberate test bugs, each applied to a copy of the tree only and never to the design\n"
RETIRED_NOTE = "# Retired ids, rows whose line is gone: "
NOT_BUILT = Path("dv/mutants/not_built.txt")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "waiver"]

# Test of each unit that a mutant runs against
UNIT_TESTS = {
    "acl":         "acl_random",
    "stats":       "stats_random",
    "irq":         "irq_messages",
    "cpl_tracker": "cpl_basic",
    "tlp_rx":      "tlp_rx_random",
    "tlp_tx":      "tlp_tx_random",
    "cfg_space":   "cfg_space_regs",
    "mmio":        "mmio_random",
    "port":        "port_random_p0",
    "parser":      "parser_frames_p0",
    "xlate":       "xlate_random",
    "dma_rx":      "dma_rx_mixed",
    "dma_tx":      "dma_tx_mixed",
    "flow_table":  "flow_random",
    "classify":    "classify_random",
    "queue_mgr":   "-",
}

OPERATORS = ["eq", "lt", "gt", "logic", "arith", "not", "bit", "index", "const"]

CONTROL_NAME = re.compile(
    r"valid|ready|vld|rdy|enable|(^|_)en($|_)|grant|gnt|state|busy|full|empty|stall"
    r"|push|pop|pending|credit|ptr|done|start|fire|accept|(^|_)go($|_)")
RESET_TEST = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)")
DECLARATION = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|logic|wire|reg|bit|int"
    r"|typedef|import|genvar|function|endfunction|task|endtask|package|endpackage"
    r"|struct|enum|`|\w+_t\s+\w|\.[A-Z][A-Z0-9_]*\s*\(|\$)")
SYSTEM_TASK = re.compile(r"\$(display|write|error|fatal|warning|info)\b")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|case|casez|unique\s+case|priority\s+case|for|while)\b")

# =============================================================================
# Units and candidate lines
# =============================================================================


def unit_files():
    units = sorted(path.name[4:-2] for path in Path("rtl").glob("*/hep_*.f")
                   if not path.name.endswith("_sva.f") and path.parent.name != "common")
    files = {unit: [] for unit in units}
    for path in sorted(Path("rtl").glob("*/hep_*.sv")):
        name = path.name
        if path.parent.name == "common" or name.endswith(("_checker.sv", "_pkg.sv")):
            continue
        owners = [unit for unit in units if name == f"hep_{unit}.sv" or name.startswith(f"hep_{unit}_")]
        if owners:
            files[max(owners, key=len)].append(path)
    return {unit: paths for unit, paths in files.items() if paths}


def strip_comments(lines):
    code = []
    in_block = False
    for line in lines:
        text = ""
        position = 0
        while position < len(line):
            if in_block:
                end = line.find("*/", position)
                stop = len(line) if end < 0 else end + 2
                text += " " * (stop - position)
                in_block = end < 0
                position = stop
            elif line.startswith("/*", position):
                in_block = True
                text += "  "
                position += 2
            elif line.startswith("//", position):
                break
            elif line[position] == '"':
                end = line.find('"', position + 1)
                end = len(line) if end < 0 else end + 1
                text += " " * (end - position)
                position = end
            else:
                text += line[position]
                position += 1
        code.append(text.rstrip())
    return code


def depths(text):
    levels = []
    depth = 0
    for char in text:
        if char in ")]}":
            depth -= 1
        levels.append(depth)
        if char in "([{":
            depth += 1
    return levels


def range_brackets(text):
    """Character positions inside [..] that hold a ':' range or a '+:' select."""
    inside = set()
    stack = []
    for position, char in enumerate(text):
        if char == "[":
            stack.append(position)
        elif char == "]" and stack:
            start = stack.pop()
            body = text[start + 1:position]
            if ":" in body:
                inside.update(range(start, position + 1))
    return inside


def assignment_end(text, levels):
    """Position just after the statement's own '=' or '<=', or 0."""
    for match in re.finditer(r"<=|(?<![=!<>])=(?!=)", text):
        if levels[match.start()] == 0:
            return match.end()
    return 0


# =============================================================================
# Mutation sites
# =============================================================================


def sites(text, operator):
    """(start, end, replacement) of each place where operator applies."""
    levels = depths(text)
    ranges = range_brackets(text)
    rhs = assignment_end(text, levels)
    found = []

    if operator == "eq":
        for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", text):
            found.append((match.start(), match.end(), "!=" if match.group() == "==" else "=="))

    elif operator == "lt":
        for match in re.finditer(r"(?<![<\-=])<(=?)(?![<=\->])", text):
            if match.group(1) and levels[match.start()] == 0 and match.start() < rhs:
                continue
            found.append((match.start(), match.end(), "<" if match.group(1) else "<="))

    elif operator == "gt":
        for match in re.finditer(r"(?<![>\-=])>(=?)(?![>=])", text):
            found.append((match.start(), match.end(), ">" if match.group(1) else ">="))

    elif operator == "logic":
        for match in re.finditer(r"&&|\|\|", text):
            found.append((match.start(), match.end(), "||" if match.group() == "&&" else "&&"))

    elif operator == "arith":
        for match in re.finditer(r"(?<=[\w)\]'])\s*([+-])(?![+\-:>=])", text):
            position = match.start(1)
            if position in ranges:
                continue
            found.append((position, position + 1, "-" if match.group(1) == "+" else "+"))

    elif operator == "not":
        for match in re.finditer(r"~|!(?!=)", text):
            found.append((match.start(), match.end(), ""))

    elif operator == "bit":
        for match in re.finditer(r"\b1'b([01])\b", text):
            found.append((match.start(), match.end(), "1'b0" if match.group(1) == "1" else "1'b1"))

    elif operator == "index":
        for match in re.finditer(r"(?<=[\w\]])\[([^\[\]:]+)\]", text):
            if "+:" in match.group() or "-:" in match.group():
                continue
            found.append((match.start(1), match.end(1), f"{match.group(1).strip()} + 1"))

    elif operator == "const":
        for match in re.finditer(r"(?<![\w'$.#])(\d+)'([sS]?)([dhb])([0-9a-fA-F_]+)\b", text):
            if match.start() in ranges:
                continue
            width, signed, base, digits = match.groups()
            if match.group() in ("1'b0", "1'b1"):
                continue
            value = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base]) + 1
            if value >= 1 << int(width):
                continue
            shown = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
            found.append((match.start(), match.end(), f"{width}'{signed}{base}{shown}"))
        for match in re.finditer(r"(?<![\w'$.#])(\d+)(?![\w'{])", text):
            if match.start() in ranges:
                continue
            found.append((match.start(), match.end(), str(int(match.group()) + 1)))

    return sorted(found)


def target_name(text, levels):
    port = re.match(r"\.(\w+)\s*\(", text)
    if port:
        return port.group(1)
    end = assignment_end(text, levels)
    if not end:
        return ""
    target = re.sub(r"^(assign\s+|else\s+|default\s*:\s*|\w+\s*:\s*)", "", text[:end].strip())
    target = re.sub(r"^.*\)\s*(?=\w)", "", target)
    match = re.match(r"[\w.]+", target)
    return match.group() if match else ""


def candidates(path):
    lines = path.read_text().splitlines()
    code = strip_comments(lines)
    found = []
    open_condition = False
    balance = 0
    statement_target = ""
    statement_open = False
    in_declaration = False

    for number, text in enumerate(code, start=1):
        stripped = text.strip()
        if not stripped:
            continue
        starts = bool(CONDITION.match(stripped))
        condition = starts or open_condition
        if starts:
            balance = 0
        if condition:
            balance += stripped.count("(") - stripped.count(")")
        open_condition = condition and balance > 0
        if statement_open and not condition and not stripped.startswith("."):
            target = statement_target
        else:
            target = target_name(stripped, depths(stripped))
            statement_target = target
        statement_open = not stripped.endswith((";", "begin", "end")) and not condition and bool(target)

        skip = in_declaration or DECLARATION.match(stripped) or SYSTEM_TASK.search(stripped) \
            or RESET_TEST.match(stripped)
        if in_declaration or DECLARATION.match(stripped):
            in_declaration = not stripped.endswith(";")
        if skip:
            continue

        operators = [operator for operator in OPERATORS if sites(stripped, operator)]
        if operators:
            control = condition or bool(CONTROL_NAME.search(target.lower().split(".")[0]))
            found.append({
                "file": str(path), "line": number, "class": "control" if control else "data",
                "old": lines[number - 1].strip(), "operators": operators,
            })

    return found


def mutate(row_text, seed_text):
    """Picks the fault of a line: the first operator that applies, in an order
    and at a site drawn from the line's own hash."""
    digest = int(hashlib.sha256(seed_text.encode()).hexdigest(), 16)
    start = digest % len(OPERATORS)
    for step in range(len(OPERATORS)):
        operator = OPERATORS[(start + step) % len(OPERATORS)]
        places = sites(strip_comments([row_text])[0], operator)
        if places:
            begin, end, replacement = places[(digest >> 8) % len(places)]
            return operator, row_text[:begin] + replacement + row_text[end:]
    return None, None


# =============================================================================
# Shares and draw
# =============================================================================


def shares(counts, total, limits=None):
    """Largest-remainder split of total in proportion to counts."""
    limits = limits or counts
    whole = sum(counts.values())
    exact = {unit: total * count / whole if whole else 0 for unit, count in counts.items()}
    result = {unit: min(int(value), limits[unit]) for unit, value in exact.items()}
    order = sorted(counts, key=lambda unit: (result[unit] - exact[unit], unit))
    while sum(result.values()) < total and any(result[unit] < limits[unit] for unit in order):
        for unit in order:
            if sum(result.values()) < total and result[unit] < limits[unit]:
                result[unit] += 1
    return result


def quotas(pool):
    """Rows of each unit and class: units in proportion to their candidate
    lines, then TOTAL / 2 control rows split in proportion to each unit's own
    control lines."""
    total = {unit: len(lines) for unit, lines in pool.items()}
    control = {unit: sum(line["class"] == "control" for line in lines) for unit, lines in pool.items()}
    share = shares(total, TOTAL)
    exact = {unit: share[unit] * control[unit] / total[unit] if total[unit] else 0 for unit in pool}
    limits = {unit: min(share[unit], control[unit]) for unit in pool}
    control_share = shares(exact, TOTAL // 2, limits)
    return {unit: {"control": control_share[unit], "data": share[unit] - control_share[unit]} for unit in pool}


def shuffled(keys):
    if not RANDOM_SOURCE.is_file():
        sys.exit(f"draw.py: {RANDOM_SOURCE} missing")
    output = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True).stdout
    return output.split()


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the table")
    parser.add_argument("--dry-run", action="store_true", help="print new rows, do not write")
    arguments = parser.parse_args()

    rows = []
    retired = []
    if TABLE.is_file():
        with TABLE.open(newline="") as handle:
            lines = handle.readlines()
        rows = list(csv.DictReader(line for line in lines if not line.startswith("#")))
        retired = [word for line in lines if line.startswith(RETIRED_NOTE)
                   for word in line[len(RETIRED_NOTE):].split()]
    held = {(row["file"], row["old"]) for row in rows}

    # Lines whose mutant did not build are never drawn again
    if NOT_BUILT.is_file():
        for entry in NOT_BUILT.read_text().splitlines():
            if entry and not entry.startswith("#"):
                path, _, text = entry.partition("\t")
                held.add((path, text))

    pool = {unit: [line for path in paths for line in candidates(path)] for unit, paths in unit_files().items()}

    added = []
    wanted = quotas(pool)
    for unit in sorted(pool):
        by_key = {f"{line['file']}:{line['line']}": line for line in pool[unit]}
        need = {kind: wanted[unit][kind] - sum(row["unit"] == unit and row["class"] == kind for row in rows)
                for kind in ("control", "data")}
        if max(need.values()) <= 0:
            continue
        for key in shuffled(sorted(by_key)):
            line = by_key[key]
            kind = line["class"]
            room = TOTAL // 2 - sum(row["class"] == kind for row in rows + added)
            if need[kind] <= 0 or room <= 0 or (line["file"], line["old"]) in held:
                continue
            operator, new = mutate(line["old"], f"{line['file']}:{line['old']}")
            held.add((line["file"], line["old"]))
            added.append({"unit": unit, "file": line["file"], "line": line["line"], "class": kind,
                          "operator": operator, "test": UNIT_TESTS.get(unit, "-"),
                          "old": line["old"], "new": new, "waiver": ""})
            need[kind] -= 1

    # Retired ids are never drawn again, so each id names one fault for good
    next_id = max((int(name[1:]) for name in [row["id"] for row in rows] + retired), default=0) + 1
    added.sort(key=lambda row: (row["unit"], row["file"], row["line"]))
    for number, row in enumerate(added):
        row["id"] = f"M{next_id + number:02d}"

    for row in added:
        print(f"{row['id']} {row['unit']:<12} {row['class']:<8} {row['operator']:<6} "
              f"{row['file']}:{row['line']}")
    print(f"draw.py: {len(added)} rows added, {len(rows) + len(added)} in the table")
    if arguments.dry_run or not added:
        return
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        handle.write(TABLE_NOTE)
        if retired:
            handle.write(RETIRED_NOTE + " ".join(retired) + "\n")
        writer.writeheader()
        writer.writerows(rows + added)


if __name__ == "__main__":
    main()
