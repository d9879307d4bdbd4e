#!/usr/bin/env bash
# =============================================================================
# gate.sh : simulation of the synthesized netlist of hep_top
# =============================================================================

set -euo pipefail

usage() {
  echo "usage: tools/gate.sh NETLIST LOGDIR TOP SEED [+plusarg | -GNAME=VALUE ...]" >&2
  exit 2
}
[ $# -ge 4 ] || usage

netlist=$1
logdir=$2
top=$3
seed=$4
shift 4

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

command -v poppy >/dev/null || { echo "gate.sh: poppy not found" >&2; exit 127; }
[ -n "${FLOW_HOME:-}" ] || { echo "gate.sh: FLOW_HOME not set" >&2; exit 1; }
if [ ! -s "$netlist" ]; then
  echo "gate.sh: FAILED, no netlist $netlist" >&2
  exit 1
fi
mkdir -p "$logdir"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# -----------------------------------------------------------------------------
# Netlist and file list
# -----------------------------------------------------------------------------

# The shell dv/gate/hep_top_gates.sv takes the name hep_top, so the netlist's
# own module is renamed in a copy
renamed=$logdir/hep_top_netlist.v
sed 's/^module hep_top(/module hep_top_netlist(/' "$netlist" >"$renamed"
count=$(grep -c '^module hep_top_netlist(' "$renamed" || true)
if [ "$count" -ne 1 ]; then
  echo "gate.sh: FAILED, module hep_top found $count times in $netlist" >&2
  exit 1
fi

# Cell models of the RVT libraries, without the flow's simplified flops
{
  for model in "$cells"/asap7sc7p5t_*_RVT_*.v; do echo "-v $model"; done
  echo "$renamed"
  echo "-f dv/gate/gate.f"
} >"$logdir/sim.f"

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

# Four-state start (every flop x), paths and timing checks off
rm -f "$logdir/status.txt"
start=$(date +%s)
status=0
HEP_RANDOM_START=0 HEP_SIM_TIMEOUT=${HEP_GATE_TIMEOUT:-3600} \
  tools/sim.sh "$logdir/sim.f" "$top" "$seed" "$logdir" \
  -nospecify --timescale 1ps/1ps --status "$logdir/status.txt" --status-ended "$@" || status=$?
elapsed=$(($(date +%s) - start))

log=$logdir/sim.log
end_ps=$(awk '$1 == "finish" { print $2 }' "$logdir/status.txt" 2>/dev/null || true)
echo "gate.sh: $top took $elapsed s of wall time, compile included," \
  "and ended at ${end_ps:-an unknown time} ps${end_ps:+ ($((end_ps / 2222)) cycles)}"

if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED' "$log" || grep -q 'TEST FAILED' "$log"; then
  grep -E '^(ERROR|FATAL)|TEST FAILED|unknown|sim.sh' "$log" | head -n 40 || true
  echo "gate.sh: $top FAILED (simulator exit $status)" >&2
  exit 1
fi
grep -E 'unknown|known in all' "$log" | head -n 40 || true
echo "gate.sh: $top PASSED"
