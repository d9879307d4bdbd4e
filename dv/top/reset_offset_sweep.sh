#!/usr/bin/env bash
# =============================================================================
# reset_offset_sweep.sh : second reset at every offset into a quiesce
# =============================================================================
#
# dv/top/reset_offset_sweep.sh [-j JOBS] [-n OFFSETS] [-s SEED]
#
# Runs the top-level test quiesce_offset for both cases (0: PF FLR into the
# quiesce of a VF FLR, 1: hot reset into the quiesce of a VF Enable clear) at
# offsets 0 to OFFSETS - 1 (default 40), through dv/run_tests.sh. Logs go to
# BUILD/qo_CASE_OFFSET/, where BUILD is $HEP_BUILD (default build).

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out_root=${HEP_BUILD:-build}

jobs=2
offsets=40
seed=601
while getopts 'j:n:s:' option; do
  case $option in
    j) jobs=$OPTARG ;;
    n) offsets=$OPTARG ;;
    s) seed=$OPTARG ;;
    *) echo "usage: dv/top/reset_offset_sweep.sh [-j JOBS] [-n OFFSETS] [-s SEED]" >&2; exit 2 ;;
  esac
done

list_dir=$out_root/reset_offset_sweep
mkdir -p "$list_dir"
cp dv/top/sim.f "$list_dir/sim.f"
: >"$list_dir/tests.txt"
for quiesce_case in 0 1; do
  for ((offset = 0; offset < offsets; offset++)); do
    echo "qo_${quiesce_case}_$offset tb_hep $seed +TEST=quiesce_offset" \
      "+QUIESCE_CASE=$quiesce_case +OFFSET=$offset +WATCHDOG=400000" >>"$list_dir/tests.txt"
  done
done

dv/run_tests.sh -j "$jobs" "$list_dir"
