#!/usr/bin/env bash
# =============================================================================
# run_planted.sh : planted faults that each proof must catch
# =============================================================================
#
# dv/formal/run_planted.sh [ID ...]
#
# Each row of dv/formal/planted.txt names a fault by ID, the proof or the
# simulation test that must catch it, the RTL file, and the text of one line
# before and after the fault. Fields are split at " | ", so a line that holds
# "|" cannot be listed. The file is copied to BUILD/formal/planted/ID,
# where BUILD is $HEP_BUILD (default build), and the fault is placed in the
# copy only. A proof row runs the proof's .sby with the copy in place of the
# file and must end in a counterexample. A simulation row runs the test with
# the copy in place of the file and must fail in an assertion of the bound
# checker (instance u_props), not only in the testbench. A fault whose text is not
# found exactly once, a build error or a time-out is no catch.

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

      # The witness reader can stop sby after the engine found its trace
      if [ "$result" != FAIL ] && grep -q 'summary: engine_[0-9]* (.*) returned FAIL' "$out/run.log"; then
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

while IFS='|' read -r id kind target file old new; do
  id=$(echo "$id" | xargs)
  [ -z "$id" ] || [[ $id == \#* ]] && continue
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  kind=$(echo "$kind" | xargs)
  target=$(echo "$target" | xargs)
  file=$(echo "$file" | xargs)
  old=${old# }
  old=${old% }
  new=${new# }
  run_fault "$id" "$kind" "$target" "$file" "$old" "$new"
done <"$table"

exit $status
