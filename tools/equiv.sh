#!/usr/bin/env bash
# =============================================================================
# equiv.sh : routed netlist of one unit against its RTL
# =============================================================================

set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: tools/equiv.sh UNIT PNR_DIR WORK_DIR [JOBS] [BUDGET_S]" >&2
  exit 2
fi

unit=$1
pnr_dir=$2
work=$3
jobs=${4:-2}
budget=${5:-3600}
top=hep_$unit

root=$(cd "$(dirname "$0")/.." && pwd -P)

for tool in gatesyn eqcheck; do
  command -v "$tool" >/dev/null || { echo "equiv.sh: $tool not found" >&2; exit 127; }
done
[ -n "${FLOW_HOME:-}" ] || { echo "equiv.sh: FLOW_HOME not set" >&2; exit 1; }

routed=$pnr_dir/results/asap7/$top/base/6_final.v
if [ ! -s "$routed" ]; then
  echo "equiv.sh: $unit FAILED, no routed netlist $routed" >&2
  exit 1
fi

# eqcheck refuses paths through links and inputs in its own folder, so it runs
# in the real work folder with every input one level down
rm -rf "$work"
mkdir -p "$work/in/stages"
work=$(cd "$work" && pwd -P)

# Lines worth keeping go to result.txt as well
note() {
  echo "$*" | tee -a "$work/result.txt"
}

if [ "$(git -C "$root" rev-parse --show-toplevel 2>/dev/null)" = "$root" ]; then
  note "$unit: sources of commit $(git -C "$root" rev-parse --short HEAD)"
  git -C "$root" status --short -- rtl syn | sed 's/^/  not committed: /' | tee -a "$work/result.txt"
else
  note "$unit: sources outside a git work tree"
fi

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
      HEP_UNIT="$unit" WORK_HOME="$work/flow" NUM_CORES="$jobs" PNR_TOOL=laypnr)
synth=("${flow[@]}" run-yosys YOSYS_EXE="$(command -v gatesyn)")

# -----------------------------------------------------------------------------
# Synthesis stages and reference
# -----------------------------------------------------------------------------

# The layout's synthesis again, with the same variables, keeping the inner
# stages that guide the search
if ! "${synth[@]}" RUN_YOSYS_ARGS="--orfs -o $work/in/synth.v" \
     SYNTH_GATESYN_STAGES="$work/in/stages" >"$work/synth.log" 2>&1; then
  tail -n 20 "$work/synth.log"
  echo "equiv.sh: $unit FAILED, synthesis with stages did not run" >&2
  exit 1
fi

# Same sources give the same netlist byte for byte, so a difference means the
# unit's RTL or settings changed after the layout. The proof still runs
# against the present RTL, and the stages then guide it less.
if cmp -s "$work/in/synth.v" "$pnr_dir/netlist/$top.v"; then
  note "$unit: layout netlist matches a synthesis of the present sources"
else
  note "$unit: NOTE layout netlist differs from a synthesis of the present sources"
fi

if ! "${synth[@]}" RUN_YOSYS_ARGS="--orfs -ref $work/in/ref.v" >"$work/ref.log" 2>&1 \
   || [ ! -s "$work/in/ref.v" ]; then
  tail -n 20 "$work/ref.log"
  echo "equiv.sh: $unit FAILED, no reference written" >&2
  exit 1
fi

# Findings other than names in use. Unknown values of the RTL are taken as
# don't-care only where the reference holds them.
found=$work/in/ref.v.found
golden_x=free
if grep -Eq '^(stop|z|latch) ' "$found"; then
  grep -E '^(stop|z|latch) ' "$found"
  echo "equiv.sh: $unit FAILED, reference has findings the proof cannot take" >&2
  exit 1
fi
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$found"; then
  grep -E '^(x|undriven|full_case|parallel_case) ' "$found" | sort | uniq -c | tee -a "$work/result.txt"
  golden_x=dont_care
fi

# Other findings of a kind that gatesyn names are kept in the result; a line
# of any other kind fails, as the proof's premises are then unknown
grep -Ev '^(wire|memory|module|file|box|x|undriven|full_case|parallel_case) |^\/\*' "$found" \
  | sed 's/^/  finding: /' | tee -a "$work/result.txt" || true
kinds='wire|memory|module|file|box|x|undriven|full_case|parallel_case|init|async|case_equality|timing|checks|library|warning'
if grep -Evq "^($kinds) |^\/\*" "$found"; then
  grep -Ev "^($kinds) |^\/\*" "$found" | head -n 5
  echo "equiv.sh: $unit FAILED, findings of a kind not understood" >&2
  exit 1
fi

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

cp "$routed" "$work/in/net.v"

libs=$("${flow[@]}" print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: *//p')
[ -n "$libs" ] || { echo "equiv.sh: $unit FAILED, no libraries from the flow" >&2; exit 1; }
lib_list=$(printf "'%s', " $libs)

cat >"$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $jobs
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------

status=0
(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.out" 2>&1 || status=$?
grep -E 'Verdict' "$work/eqcheck.out" | tee -a "$work/result.txt" || tail -n 10 "$work/eqcheck.out"

# Exit 0 alone is a proof; 2 (no answer) can hide a real difference
if [ "$status" -eq 0 ]; then
  note "equiv.sh: $unit PASSED (routed netlist equal to RTL, golden_x $golden_x)"
else
  note "equiv.sh: $unit FAILED (eqcheck exit $status)" >&2
fi
exit "$status"
