#!/usr/bin/env bash
# Runs every test of a list in parallel and prints one result line per test
set -uo pipefail

list=$1
: "${SIM:?simulator command not set}"
: "${BUILD:=build/test}"
: "${JOBS:=2}"
mkdir -p "$BUILD"

run_one() {
  local name=$1 flist=$2 top=$3 seed=$4 known=$5
  shift 5
  local log="$BUILD/$name.log"
  local start=$SECONDS
  if [[ $known != - && $known != known ]]; then
    printf '%-6s %-28s %4ds  list column 5 is "%s", not - or known\n' FAIL "$name" 0 "$known"
    return
  fi
  $SIM -f "$flist" --top "$top" --seed "$seed" "$@" >"$log" 2>&1
  local rc=$?
  local verdict=FAIL
  if [[ $rc -eq 0 ]] && grep -qiE '(^|[^a-z])passed' "$log" && ! grep -qE 'FAILED|Error|error:' "$log"; then
    verdict=PASS
  fi
  # A known failure counts only when the testbench ran to its own verdict; a crash stays a failure
  local note=$log
  if [[ $known == known ]]; then
    if [[ $verdict == PASS ]]; then
      verdict=XPASS
    elif [[ $rc -eq 1 ]] && grep -qE 'FAILED.*[0-9]+ of [0-9]+ checks' "$log"; then
      verdict=XFAIL
    else
      note="$log (known test ended without its verdict, exit $rc)"
    fi
  fi
  printf '%-6s %-28s %4ds  %s\n' "$verdict" "$name" $((SECONDS - start)) "$note"
}
export -f run_one
export SIM BUILD

grep -vE '^\s*(#|$)' "$list" |
  xargs -P "$JOBS" -L 1 bash -c 'run_one "$@"' _ |
  tee "$BUILD/results.txt"

pass=$(grep -cE '^(PASS|XPASS) ' "$BUILD/results.txt")
fail=$(grep -cE '^FAIL ' "$BUILD/results.txt")
known=$(grep -cE '^XFAIL ' "$BUILD/results.txt")
echo "known failing, listed in the known issues: $known"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 && $pass -gt 0 ]]
