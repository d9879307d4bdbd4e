#!/usr/bin/env bash
# =============================================================================
# elab.sh : design rule check of one build by the synthesis tool
# =============================================================================
#
# tools/elab.sh BUILD TOP FILELIST [NAME=VALUE ...]
#
# Reads the whole design with the RAM macro path selected (HEP_MACROS) and the
# macros as black boxes, and refuses latches, combinational loops, undriven
# and multiply driven nets, also in logic that no output depends on, and array
# reads that can pass their end. Exits 0 only when the tool exits 0 and reports
# none of these. Log: $HEP_BUILD/elab/BUILD/
# (HEP_BUILD defaults to build).

set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: tools/elab.sh BUILD TOP FILELIST [NAME=VALUE ...]" >&2
  exit 2
fi

build=$1
top=$2
filelist=$3
shift 3

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

command -v gatesyn >/dev/null || { echo "elab.sh: gatesyn not found" >&2; exit 127; }
[ -f "$filelist" ] || { echo "elab.sh: $filelist missing" >&2; exit 1; }

out=${HEP_BUILD:-build}/elab/$build
mkdir -p "$out"
log=$out/elab.log

# Macro shells are trusted sources, and each macro stays a black box
models=rtl/common/macro_models
args=(lint --top "$top" --rules chip --no-latches --portable -D HEP_MACROS)
for file in $(grep -v '^\s*$' "$models/macro_models.f"); do
  args+=(--ours "$file")
done
for macro in $(sed -n 's/^module \(fake[a-z0-9_]*\).*/\1/p' "$models"/asap7_*.sv); do
  args+=(--blackbox "$macro")
done
for parameter in "$@"; do
  args+=(-G "$parameter")
done
args+=(-f "$filelist")

status=0
gatesyn "${args[@]}" >"$log" 2>&1 || status=$?
# An array read that can pass its end gives X in simulation and any value in
# a netlist, so that warning fails the check like an error
if grep -qE '^(ERROR|Warning: \[SV-276\])' "$log"; then
  [ "$status" -ne 0 ] || status=1
fi

grep -E '^(ERROR|Warning)' "$log" || true
if [ "$status" -ne 0 ]; then
  echo "elab.sh: $build failed (exit $status), see $log" >&2
else
  echo "elab.sh: $build clean"
fi
exit "$status"
