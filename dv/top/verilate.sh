#!/usr/bin/env bash
# =============================================================================
# verilate.sh : build and run the top-level testbench in Verilator
# =============================================================================
#
# dv/top/verilate.sh [TEST [SEED [+plusarg ...]]]
#
# Builds build/top/verilator/Vtb_hep with line, branch and user coverage, then
# runs TEST (default enum_basic) and leaves its coverage data beside the log.

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

test=${1:-enum_basic}
seed=${2:-1}
shift $(( $# > 2 ? 2 : $# ))

out=build/top/verilator
mkdir -p "$out"

verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style dv/coverage/coverage.vlt \
  --top-module tb_hep -f dv/top/sim.f --Mdir "$out" --build-jobs "$(nproc)" \
  -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" >"$out/build.log" 2>&1 ||
  { tail -n 30 "$out/build.log"; exit 1; }

run=$out/$test
mkdir -p "$run"
"$out/Vtb_hep" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+100000 \
  +verilator+coverage+file+"$run/coverage.dat" "$@" >"$run/sim.log" 2>&1 || true
tail -n 3 "$run/sim.log"
grep -q '^TEST PASSED' "$run/sim.log"
