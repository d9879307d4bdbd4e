#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : runs the simulation tests listed in dv/**/tests.txt
# =============================================================================
#
# dv/run_tests.sh [-j JOBS] [-k PATTERN] [DIR ...]
#
# Each DIR (default: every folder under dv/ with a tests.txt) holds sim.f and
# tests.txt. A tests.txt line is
#   NAME TOP SEED [xfail] [+plusarg | -GNAME=VALUE ...]
# and blank lines and lines starting with # are skipped. PATTERN is an extended
# regular expression matched against DIR/NAME. Logs go to BUILD/NAME/, where
# BUILD is $HEP_BUILD (default build).
#
# A test passes when the simulator hook exits 0, its log has a line starting
# with "TEST PASSED" and no line holding "TEST FAILED". The hook fails a run
# whose log reports an error or a failed assertion. A test marked xfail that
# fails is a known issue and counts as passed; one that passes is an XPASS,
# reported so that its mark can be removed. The script exits 1 when a test
# without xfail fails or when no test ran.

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out_root=${HEP_BUILD:-build}

jobs=$(nproc)
pattern=''
while getopts 'j:k:' option; do
  case $option in
    j) jobs=$OPTARG ;;
    k) pattern=$OPTARG ;;
    *) echo "usage: dv/run_tests.sh [-j JOBS] [-k PATTERN] [DIR ...]" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))

# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------

if [ $# -gt 0 ]; then
  dirs=("$@")
else
  mapfile -t dirs < <(find dv -name tests.txt -printf '%h\n' | sort)
fi

# Each run keeps its own list, so that runs at the same time do not mix
mkdir -p "$out_root/tests"
run_dir=$(mktemp -d "$out_root/tests/run.XXXXXX")
list=$run_dir/list.txt
: >"$list"
declare -A seen=()
reserved=' lint elab synth tests venv '
errors=0

for dir in "${dirs[@]}"; do
  dir=${dir%/}
  if [ ! -f "$dir/tests.txt" ] || [ ! -f "$dir/sim.f" ]; then
    echo "run_tests.sh: $dir needs tests.txt and sim.f" >&2
    errors=$((errors + 1))
    continue
  fi
  line_number=0
  while read -r -a fields || [ ${#fields[@]} -gt 0 ]; do
    line_number=$((line_number + 1))
    [ ${#fields[@]} -eq 0 ] && continue
    [[ ${fields[0]} == \#* ]] && continue
    where="$dir/tests.txt:$line_number"
    name=${fields[0]}
    if [ ${#fields[@]} -lt 3 ] || [[ ! $name =~ ^[A-Za-z0-9_]+$ ]] || [[ ! ${fields[2]} =~ ^[0-9]+$ ]]; then
      echo "run_tests.sh: $where: expected NAME TOP SEED [xfail] [options]" >&2
      errors=$((errors + 1))
      continue
    fi
    if [ -n "${seen[$name]:-}" ] || [[ $reserved == *" $name "* ]]; then
      echo "run_tests.sh: $where: test name $name is taken" >&2
      errors=$((errors + 1))
      continue
    fi
    seen[$name]=1
    expect=pass
    options=("${fields[@]:3}")
    if [ ${#options[@]} -gt 0 ] && [ "${options[0]}" = xfail ]; then
      expect=xfail
      options=("${options[@]:1}")
    fi
    for option in "${options[@]}"; do
      if [[ ! $option =~ ^(\+|-G) ]]; then
        echo "run_tests.sh: $where: option $option is neither +plusarg nor -GNAME=VALUE" >&2
        errors=$((errors + 1))
      fi
    done
    if [ -n "$pattern" ] && ! [[ "$dir/$name" =~ $pattern ]]; then
      continue
    fi
    echo "$dir $name ${fields[1]} ${fields[2]} $expect${options[*]:+ ${options[*]}}" >>"$list"
  done <"$dir/tests.txt"
done

if [ "$errors" -ne 0 ]; then
  echo "run_tests.sh: $errors errors in the test lists" >&2
  echo "0 passed, 0 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------

run_one() {
  local dir=$1 name=$2 top=$3 seed=$4 expect=$5
  shift 5
  local out=$out_root/$name
  local log=$out/sim.log
  local status=0 passed=0 reason='' verdict start

  rm -rf "$out"
  mkdir -p "$out"
  start=$(date +%s)
  tools/sim.sh "$dir/sim.f" "$top" "$seed" "$out" "$@" >"$out/hook.log" 2>&1 || status=$?

  if [ ! -f "$log" ]; then
    reason="no log (hook exit $status)"
  elif [ "$status" -ne 0 ]; then
    reason="simulator exit $status or error in log"
  elif grep -q 'TEST FAILED' "$log"; then
    reason='TEST FAILED in log'
  elif ! grep -q '^TEST PASSED' "$log"; then
    reason='no TEST PASSED line'
  else
    passed=1
  fi

  case "$expect:$passed" in
    pass:1)  verdict=PASS ;;
    pass:0)  verdict=FAIL ;;
    xfail:0) verdict=XFAIL ;;
    xfail:1) verdict=XPASS ;;
  esac
  echo "$verdict $name $reason" >"$out/result"
  printf '%-5s %-32s %4ss%s\n' "$verdict" "$name" "$(($(date +%s) - start))" "${reason:+  ($reason, $log)}"
}
export -f run_one
export out_root

# -----------------------------------------------------------------------------
# Run and summarize
# -----------------------------------------------------------------------------

if [ -d build/venv/bin ]; then
  PATH=$root/build/venv/bin:$PATH
fi

count=$(wc -l <"$list")
echo "running $count tests on $jobs jobs"
if [ "$count" -gt 0 ]; then
  # One line a job, split into words by the shell (no field holds a space)
  xargs -a "$list" -d '\n' -n 1 -P "$jobs" bash -c 'run_one $1' _ || true
fi

passed=0
failed=0
known=()
xpassed=()
failures=()
while read -r dir name _; do
  result=$out_root/$name/result
  verdict=FAIL
  [ -f "$result" ] && read -r verdict _ <"$result"
  case $verdict in
    PASS)  passed=$((passed + 1)) ;;
    XFAIL) passed=$((passed + 1)); known+=("$dir/$name") ;;
    XPASS) passed=$((passed + 1)); xpassed+=("$dir/$name") ;;
    *)     failed=$((failed + 1)); failures+=("$dir/$name") ;;
  esac
done <"$list"

echo
for test in "${known[@]}"; do echo "known issue (xfail): $test"; done
for test in "${xpassed[@]}"; do echo "XPASS, remove its xfail mark: $test"; done
for test in "${failures[@]}"; do echo "failed: $test"; done
[ "$count" -gt 0 ] || echo "run_tests.sh: no test ran"
echo "$passed passed, $failed failed"

[ "$failed" -eq 0 ] && [ "$count" -gt 0 ]
