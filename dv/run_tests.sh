#!/usr/bin/env bash
# Runs every test of a list in parallel and prints one result line per test
set -uo pipefail

list=$1
: "${SIM:?simulator command not set}"
: "${BUILD:=build/test}"
: "${JOBS:=2}"
: "${TIMES:=dv/tests/times.txt}"
: "${SIM_CACHE:=}"
mkdir -p "$BUILD"

# The simulator keeps each compiled testbench here. It is emptied on every start, so that a run
# never takes a testbench compiled from other sources.
cache=()
if [[ -n $SIM_CACHE ]]; then
  rm -rf "$BUILD/cache"
  mkdir -p "$BUILD/cache"
  read -ra cache <<<"$SIM_CACHE $BUILD/cache"
fi

run_one() {
  local name=$1 flist=$2 top=$3 seed=$4 known=$5
  shift 5
  local log="$BUILD/$name.log"
  local start=$SECONDS
  if [[ $known != - && $known != known ]]; then
    printf '%-6s %-28s %4ds  list column 5 is "%s", not - or known\n' FAIL "$name" 0 "$known"
    return
  fi
  # shellcheck disable=SC2086
  $SIM $CACHE_ARGS -f "$flist" --top "$top" --seed "$seed" "$@" >"$log" 2>&1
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
CACHE_ARGS="${cache[*]}"
export SIM BUILD CACHE_ARGS

# Longest first, from the times table; a test missing from it counts as the longest
tests=$(awk -v times="$TIMES" '
  BEGIN { while ((getline row < times) > 0) { split(row, f, " "); if (f[1] !~ /^#/) seconds[f[1]] = f[2] } }
  !/^[[:space:]]*(#|$)/ { print (($1 in seconds) ? seconds[$1] : 999999) "\t" $0 }' \
  "$list" | sort -t$'\t' -k1,1nr -s)

# With the cache, the shortest test of each testbench with more than one runs first and compiles
# it for the others
if ((${#cache[@]})); then
  first=$(awk -F'\t' '{ split($2, f, " "); key = f[2] " " f[3]; count[key]++; line[key] = $0 }
    END { for (key in line) if (count[key] > 1) print line[key] }' <<<"$tests" | sort -t$'\t' -k1,1nr -s)
  rest=$(grep -vxF -f <(printf '%s\n' "$first") <<<"$tests")
else
  first=$tests
  rest=
fi

: >"$BUILD/results.txt"
for part in "$first" "$rest"; do
  [[ -n $part ]] || continue
  cut -f2- <<<"$part" | xargs -P "$JOBS" -L 1 bash -c 'run_one "$@"' _ | tee -a "$BUILD/results.txt"
done

pass=$(grep -cE '^(PASS|XPASS) ' "$BUILD/results.txt")
fail=$(grep -cE '^FAIL ' "$BUILD/results.txt")
known=$(grep -cE '^XFAIL ' "$BUILD/results.txt")
echo "known failing, listed in the known issues: $known"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 && $pass -gt 0 ]]
