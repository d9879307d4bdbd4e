#!/usr/bin/env bash
# =============================================================================
# eqy.sh : equivalence proof of one surviving mutant
# =============================================================================
#
# dv/mutants/eqy.sh ID
#
# Copies the mutant's file as gold.sv, applies the row of dv/mutants/table.csv
# to a second copy as gate.sv, and runs eqy with dv/mutants/eqy/ID.eqy in
# build/mutants/eqy/ID. Exits 0 only when eqy proves every partition.

set -euo pipefail
cd "$(dirname "$0")/../.."
id=$1
config=dv/mutants/eqy/$id.eqy
[ -f "$config" ] || { echo "eqy.sh: $config missing" >&2; exit 2; }
command -v eqy >/dev/null || { echo "eqy.sh: eqy not found" >&2; exit 127; }

work=build/mutants/eqy/$id
rm -rf "$work"
mkdir -p "$work"
python3 - "$id" "$work" <<'PY'
import csv, sys
from pathlib import Path
ident, work = sys.argv[1], Path(sys.argv[2])
row = next(r for r in csv.DictReader(open("dv/mutants/table.csv")) if r["id"] == ident)
lines = Path(row["file"]).read_text().split("\n")
hits = [i for i, line in enumerate(lines) if line.strip() == row["old"].strip()]
if len(hits) != 1:
    sys.exit(f"eqy.sh: old text of {ident} found {len(hits)} times")
(work / "gold.sv").write_text("\n".join(lines))
lines[hits[0]] = lines[hits[0]].replace(row["old"].strip(), row["new"].strip())
(work / "gate.sv").write_text("\n".join(lines))
PY
cp "$config" "$work/$id.eqy"
cd "$work"
eqy -j "${JOBS:-4}" -f "$id.eqy" > eqy.log 2>&1 || { tail -n 20 eqy.log; exit 1; }
grep -q "Successfully proved" eqy.log || grep -q "PASS" eqy.log || { tail -n 20 eqy.log; exit 1; }
echo "eqy.sh: $id proved equivalent"
