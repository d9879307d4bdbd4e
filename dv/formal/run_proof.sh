#!/usr/bin/env bash
# =============================================================================
# run_proof.sh : one SymbiYosys proof and its verdict
# =============================================================================
#
# dv/formal/run_proof.sh NAME pass|xfail
#
# Runs dv/formal/NAME.sby in BUILD/formal/NAME, where BUILD is $HEP_BUILD
# (default build), and writes one verdict line to BUILD/formal/NAME.result. PASS needs the status PASS from SymbiYosys. A
# proof marked xfail is a known failure and must end in a counterexample
# (XFAIL). An error, an unknown result or a time-out fails either way.

set -uo pipefail

if [ $# -ne 2 ] || { [ "$2" != pass ] && [ "$2" != xfail ]; }; then
  echo "usage: dv/formal/run_proof.sh NAME pass|xfail" >&2
  exit 2
fi

name=$1
expect=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=${HEP_BUILD:-build}/formal/$name
limit=${HEP_FORMAL_TIMEOUT:-600}
mkdir -p "${HEP_BUILD:-build}/formal"
rm -f "$out.result"

if ! command -v sby >/dev/null; then
  echo "FAIL  $name  sby not found" | tee "$out.result"
  exit 127
fi

# -----------------------------------------------------------------------------
# Run and classify
# -----------------------------------------------------------------------------

start=$(date +%s)
status=0
timeout "$limit" sby -f "dv/formal/$name.sby" -d "$out" >"$out.log" 2>&1 || status=$?
elapsed=$(($(date +%s) - start))

result=NONE
if [ "$status" -eq 124 ]; then
  result=TIMEOUT
elif [ -s "$out/status" ]; then
  read -r result _ <"$out/status"
fi

case $expect:$result in
  pass:PASS)  verdict=PASS ;;
  xfail:FAIL) verdict=XFAIL ;;
  xfail:PASS) verdict=XPASS ;;
  *)          verdict=FAIL ;;
esac

line=$(printf '%-5s %-20s %-8s %5ss' "$verdict" "$name" "$result" "$elapsed")
trace=$(grep -m1 -o 'failed assertion .*' "$out.log" || true)
echo "$line${trace:+  ($trace)}" | tee "$out.result"

[ "$verdict" != FAIL ]
