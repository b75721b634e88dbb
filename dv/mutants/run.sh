#!/usr/bin/env bash
# Mutant runs: each row of the table on a scratch copy of the tree, against its own test
set -uo pipefail

: "${SIM:?simulator command not set}"
: "${SIM_CHECK:?build-only simulator command not set}"
: "${BUILD:=build/mutants}"
: "${JOBS:=4}"
: "${TIMEOUT:=900}"
TABLE=${TABLE:-dv/mutants/mutants.tsv}
EQUIVALENT=${EQUIVALENT:-dv/mutants/equivalent.tsv}
LIST=${LIST:-dv/tests/list.txt}

root=$(pwd)
BUILD=$(mkdir -p "$BUILD" && cd "$BUILD" && pwd)
rm -rf "$BUILD/rows" "$BUILD/baseline"
mkdir -p "$BUILD/rows" "$BUILD/baseline"

# One snapshot of the committed tree for every row, so that edits landing mid-run cannot mix in
if git -C "$root" rev-parse --verify -q HEAD >/dev/null; then
  git -C "$root" archive --format=tar --prefix=./ -o "$BUILD/tree.tar" HEAD || exit 1
  echo "tree: commit $(git -C "$root" rev-parse --short HEAD)"
else
  tar --exclude=./build -cf "$BUILD/tree.tar" -C "$root" . || exit 1
  echo "tree: working copy"
fi

# Test command from the list: flist, top, seed, plusargs
test_args() {
  awk -v name="$1" '$1 == name && $1 !~ /^#/ {
    line = $2 " " $3 " " $4; for (i = 6; i <= NF; i++) line = line " " $i; print line; exit }' "$LIST"
}

# Runs one test in a tree; prints pass, fail, timeout or build-error
run_test() {
  local tree=$1 name=$2 log=$3
  local flist top seed plusargs
  read -r flist top seed plusargs <<<"$(test_args "$name")"
  if [[ -z ${flist:-} ]]; then
    echo "no-test"
    return
  fi
  # shellcheck disable=SC2086
  if ! (cd "$tree" && $SIM_CHECK -f "$flist" --top "$top" $plusargs) >"$log.build" 2>&1; then
    echo "build-error"
    return
  fi
  # shellcheck disable=SC2086
  (cd "$tree" && timeout "$TIMEOUT" $SIM -f "$flist" --top "$top" --seed "$seed" $plusargs) >"$log" 2>&1
  local rc=$?
  if [[ $rc -eq 124 || $rc -eq 137 ]]; then
    echo "timeout"
  elif [[ $rc -eq 0 ]] && grep -qiE '(^|[^a-z])passed' "$log" && ! grep -qE 'FAILED|Error|error:' "$log"; then
    echo "pass"
  else
    echo "fail"
  fi
}

# Applies one row to its own tree and runs its test
run_row() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local dir="$BUILD/rows/$id" start=$SECONDS
  mkdir -p "$dir/tree"
  tar -xf "$BUILD/tree.tar" -C "$dir/tree"

  # Find the old text, at its own line first and else the nearest exact match
  local target="$dir/tree/$file" at="" note=""
  if [[ -f $target ]]; then
    at=$(awk -v old="$old" -v want="$line" '
      { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
        if (text == old) { d = NR - want; if (d < 0) d = -d
          if (best == "" || d < bestd) { best = NR; bestd = d } } }
      END { print best }' "$target")
  fi
  if [[ -z $at ]]; then
    printf '%s\tgone\t-\t%s\n' "$id" "old text not found in $file" >"$dir/result"
    rm -rf "$dir/tree"
    return
  fi
  [[ $at != "$line" ]] && note="line moved from $line to $at"

  # Keep the indentation and change only that line
  NEW="$new" awk -v at="$at" 'NR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$target" >"$target.mutant" && mv "$target.mutant" "$target"
  local changed
  changed=$(tar -xOf "$BUILD/tree.tar" "./$file" | diff - "$target" | grep -c '^[<>]')
  if [[ $changed -ne 2 ]]; then
    printf '%s\terror\t-\t%s\n' "$id" "the change touched $changed lines" >"$dir/result"
    return
  fi

  local verdict result baseline
  baseline=$(cat "$BUILD/baseline/$test.verdict" 2>/dev/null || echo missing)
  if [[ $baseline != pass ]]; then
    result="error"
    note="${note:+$note, }test $test does not pass unchanged ($baseline)"
  else
    verdict=$(run_test "$dir/tree" "$test" "$dir/$test.log")
    case $verdict in
      fail)
        result="killed"
        grep -qE 'watchdog,? no end after' "$dir/$test.log" && note="${note:+$note, }by the cycle watchdog" ;;
      pass) result="survived" ;;
      *) result=$verdict ;;
    esac
  fi
  printf '%s\t%s\t%d\t%s\n' "$id" "$result" $((SECONDS - start)) "$note" >"$dir/result"
  rm -rf "$dir/tree"
}

# Every test of the table unchanged
run_baseline() {
  local test=$1
  run_test "$BUILD/baseline/tree" "$test" "$BUILD/baseline/$test.log" >"$BUILD/baseline/$test.verdict"
}

export -f test_args run_test run_row run_baseline
export SIM SIM_CHECK BUILD TIMEOUT LIST

rows=$(grep -vE '^(#|id	|\s*$)' "$TABLE")
start=$SECONDS

mkdir -p "$BUILD/baseline/tree"
tar -xf "$BUILD/tree.tar" -C "$BUILD/baseline/tree"
cut -f6 <<<"$rows" | sort -u | xargs -P "$JOBS" -I{} bash -c 'run_baseline "$1"' _ {}
for verdict in "$BUILD"/baseline/*.verdict; do
  echo "baseline $(basename "$verdict" .verdict): $(cat "$verdict")"
done

while IFS=$'\t' read -r id unit kind file line test operator old new; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done <<<"$rows" | xargs -0 -n 6 -P "$JOBS" bash -c 'run_row "$@"' _

# Results table
results="$BUILD/results.tsv"
printf 'id\tunit\tkind\tfile\tline\ttest\told\tnew\tresult\tseconds\tnote\n' >"$results"
while IFS=$'\t' read -r id unit kind file line test operator old new; do
  IFS=$'\t' read -r _ result seconds note <"$BUILD/rows/$id/result" 2>/dev/null ||
    { result="error"; seconds="-"; note="no result written"; }
  # A survivor listed as proved equivalent, waived, or open (a listed known issue)
  if [[ $result == survived ]] && grep -qE "^$id	" "$EQUIVALENT" 2>/dev/null; then
    result=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$EQUIVALENT")
    note="${note:+$note, }$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$EQUIVALENT")"
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
    "$id" "$unit" "$kind" "$file" "$line" "$test" "$old" "$new" "$result" "$seconds" "$note" >>"$results"
  printf '%-4s %-7s %-8s %-24s %s\n' "$id" "$unit" "$result" "$test" "$note"
done <<<"$rows"

count() { awk -F'\t' -v r="$1" 'NR > 1 && $9 == r' "$results" | wc -l; }
killed=$(count killed)
survived=$(count survived)
equivalent=$(count proved)
waived=$(count waived)
open=$(count open)
left=$(($(count gone) + $(count build-error)))
broken=$(($(count timeout) + $(count error) + $(count no-test)))
echo "killed $killed, survived $survived, proved equivalent $equivalent, waived $waived," \
  "open and listed $open, left the table $left, not run $broken," \
  "in $((SECONDS - start)) s; table in $results"
[[ $survived -eq 0 && $broken -eq 0 && $killed -gt 0 && $waived -le 2 ]]
