#!/usr/bin/env bash
# =============================================================================
# sim.sh : one simulation run of a test
# =============================================================================
#
# tools/sim.sh FILELIST TOP SEED LOGDIR [+plusarg | -GNAME=VALUE ...]
#
# Runs from the repository root. The instance TOP.dut starts from a random
# two-state state drawn from SEED. Exits 0 only when the simulator exits 0 and
# its log holds none of the simulator's own error reports.
#
# +cocotb=MODULE runs the cocotb tests of MODULE (found beside FILELIST) with
# TOP as their toplevel, and appends TEST PASSED to the log only when at least
# one test ran and none failed.

set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: tools/sim.sh FILELIST TOP SEED LOGDIR [+plusarg | -GNAME=VALUE ...]" >&2
  exit 2
fi

filelist=$1
top=$2
seed=$3
logdir=$4
shift 4

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$logdir"
logdir=$(cd "$logdir" && pwd)
log=$logdir/sim.log
cd "$root"

command -v poppy >/dev/null || { echo "sim.sh: poppy not found" >&2; exit 127; }

args=(sim -f "$filelist" --top "$top" --seed "$seed")

# cocotb through the VPI; a failed cocotb test does not change the exit code
cocotb_module=''
words=()
for word in "$@"; do
  case $word in
    +cocotb=*) cocotb_module=${word#+cocotb=} ;;
    *) words+=("$word") ;;
  esac
done
set -- ${words[@]+"${words[@]}"}

if [ -n "$cocotb_module" ]; then
  python=python3
  [ -x build/venv/bin/python ] && python=$root/build/venv/bin/python
  libpython=$("$python" -m cocotb_tools.config --libpython)
  entry=$("$python" -m cocotb_tools.config --pygpi-entry-point)
  vpi=$("$python" -m cocotb_tools.config --lib-name-path vpi icarus)
  export COCOTB_TEST_MODULES=$cocotb_module
  export COCOTB_TOPLEVEL=$top
  export COCOTB_RANDOM_SEED=$seed
  export COCOTB_RESULTS_FILE=$logdir/results.xml
  export PYGPI_PYTHON_BIN=$python
  export GPI_USERS="$libpython;$entry"
  export PYTHONPATH=$root/$(dirname "$filelist"):$root${PYTHONPATH:+:$PYTHONPATH}
  rm -f "$COCOTB_RESULTS_FILE"
  args+=(--timescale 1ns/1ps -vpi "$vpi")
fi

# Random start state of the design under test (HEP_RANDOM_START=0 turns it off)
if [ "${HEP_RANDOM_START:-1}" != 0 ]; then
  args+=(--two-state="random:$seed" --two-state-scope "$top.dut")
fi

# Wall-clock limit of one run, in seconds
limit=${HEP_SIM_TIMEOUT:-900}

status=0
timeout "$limit" poppy "${args[@]}" "$@" >"$log" 2>&1 || status=$?

if [ "$status" -eq 124 ]; then
  echo "sim.sh: stopped after $limit s" >>"$log"
fi

if [ -n "$cocotb_module" ]; then
  "$python" - "$logdir/results.xml" >>"$log" <<'PYTHON'
import sys
import xml.etree.ElementTree as tree

try:
    cases = list(tree.parse(sys.argv[1]).getroot().iter("testcase"))
except (OSError, tree.ParseError) as error:
    print(f"TEST FAILED: no cocotb results ({error})")
    sys.exit()
failed = [case.get("name") for case in cases
          if case.find("failure") is not None or case.find("error") is not None]
if not cases or failed:
    print(f"TEST FAILED: cocotb ran {len(cases)} tests, failed {failed}")
else:
    print("TEST PASSED")
PYTHON
fi

# Reports of $error, $fatal, failed assertions and the simulator's own errors
if grep -qE '^(ERROR|FATAL):|assertion failed|^poppy: error' "$log"; then
  [ "$status" -ne 0 ] || status=1
fi

exit "$status"
