#!/usr/bin/env bash
# =============================================================================
# run_planted.sh : planted faults that each proof must catch
# =============================================================================
#
# dv/formal/run_planted.sh [ID ...]
#
# The fault of each row of dv/formal/planted.txt is placed in a copy of its
# file under BUILD/formal/planted/ID. It is caught when its proof ends in a
# counterexample, or when its simulation test fails in an assertion of the
# bound checker (instance u_props) and not only in the testbench. A faulty
# line found other than once, a build error, a time-out or a failed induction
# step is no catch.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build=${HEP_BUILD:-build}
limit=${HEP_FORMAL_TIMEOUT:-600}
table=dv/formal/planted.txt
status=0

# -----------------------------------------------------------------------------
# File lists with one file replaced
# -----------------------------------------------------------------------------

expand_list() {
  local list=$1 file=$2 copy=$3 line
  while read -r line || [ -n "$line" ]; do
    case $line in
      -f\ *) expand_list "${line#-f }" "$file" "$copy" ;;
      "$file") echo "$copy" ;;
      *) echo "$line" ;;
    esac
  done <"$list"
}

# -----------------------------------------------------------------------------
# Engine counterexample
# -----------------------------------------------------------------------------

engine_trace() {
  local dir=$1 log=$2 line engine file
  while IFS= read -r line; do
    [[ $line =~ summary:\ engine_([0-9]+)\ \(.*\)\ returned\ FAIL(\ for\ basecase)?$ ]] || continue
    engine=${BASH_REMATCH[1]}
    for file in trace.aiw trace.yw trace.vcd; do
      [ -s "$dir/engine_$engine/$file" ] && return 0
    done
  done < <(grep 'summary: engine_[0-9]* (.*) returned FAIL' "$log")
  return 1
}

# -----------------------------------------------------------------------------
# One fault
# -----------------------------------------------------------------------------

run_fault() {
  local id=$1 kind=$2 target=$3 file=$4 old=$5 new=$6
  local out=$build/formal/planted/$id
  local copy=$out/$(basename "$file")
  local found result=NONE start verdict

  rm -rf "$out"
  mkdir -p "$out"
  start=$(date +%s)
  found=$(grep -c -F -x -- "$old" "$file" || true)

  if [ "$found" != 1 ]; then
    result="line found $found times"
  else
    OLD=$old NEW=$new awk '$0 == ENVIRON["OLD"] { print ENVIRON["NEW"]; next } { print }' \
      "$file" >"$copy"
    if [ "$kind" = proof ]; then
      sed "s|^$file\$|$root/$copy|" "dv/formal/$target.sby" >"$out/$target.sby"
      timeout "$limit" sby -f "$out/$target.sby" -d "$out/run" >"$out/run.log" 2>&1
      if [ -s "$out/run/status" ]; then
        read -r result _ <"$out/run/status"
      fi

      # The witness reader can stop sby after the engine wrote its trace, so
      # an engine's FAIL with the trace on disk is a counterexample too. A
      # failed induction step is not one.
      if [ "$result" != FAIL ] && engine_trace "$out/run" "$out/run.log"; then
        result=FAIL
      fi
    else
      local dir=${target%/*} test=${target##*/} fields
      expand_list "$dir/sim.f" "$file" "$copy" >"$out/sim.f"
      read -r -a fields < <(grep -E "^$test[[:space:]]" "$dir/tests.txt")
      if [ ${#fields[@]} -ge 3 ]; then
        if timeout "$limit" tools/sim.sh "$out/sim.f" "${fields[1]}" "${fields[2]}" "$out" \
             "${fields[@]:3}" >"$out/run.log" 2>&1; then
          result=PASS
        elif grep -q 'u_props' "$out/sim.log" 2>/dev/null; then
          result=FAIL
        else
          result=OTHER
        fi
      fi
    fi
  fi

  if [ "$result" = FAIL ]; then
    verdict=CAUGHT
  else
    verdict=MISSED
    status=1
  fi
  printf '%-6s %-24s %-28s %-8s %5ss\n' "$verdict" "$id" "$target" "$result" \
    "$(($(date +%s) - start))" | tee "$out.result"
}

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

trim() {
  local text=$1
  text=${text#"${text%%[![:space:]]*}"}
  echo "${text%"${text##*[![:space:]]}"}"
}

while IFS= read -r row || [ -n "$row" ]; do
  [[ $row =~ ^[[:space:]]*(#|$) ]] && continue
  IFS='|' read -r id kind target file old new <<<"$row"
  id=$(trim "$id")
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  kind=$(trim "$kind")
  target=$(trim "$target")
  file=$(trim "$file")
  old=${old# }
  old=${old% }
  new=${new# }
  run_fault "$id" "$kind" "$target" "$file" "$old" "$new"
done <"$table"

exit $status
