#!/usr/bin/env bash
# Apply a mutant of the table to a copy of the tree and run its test there (a row is killed when its test fails).
# usage: run.sh one ID      build and run one row, write its result line
#        run.sh summary ID...   list the results of those rows and fail unless each is killed or waived
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-build}
[[ "$build" == /* ]] || build=$root/$build
out=$build/mutants
mkdir -p "$out"

one() {
  local id=$1 file line class old new test status text
  IFS=$'\t' read -r _ file line class old new test status text < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table") || true
  [ -n "$file" ] || { echo "mutant $id: not in the table"; exit 1; }
  local dir=$out/$id
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/syn" "$root/Makefile" "$dir/"
  local at result
  if ! at=$(python3 "$root/dv/mutants/apply.py" "$dir/$file" "$line" "$old" "$new" "$text"); then
    result="$id\tGONE\t$file no longer holds: $text"
  elif ! make -C "$dir" --no-print-directory BUILD=build "${test/unit-/unit-build-}" > "$dir/build.log" 2>&1; then
    result="$id\tNOBUILD\t$file:$at"
  elif timeout 1800 make -C "$dir" --no-print-directory --no-keep-going BUILD=build "${test/unit-/unit-run-}" > "$dir/run.log" 2>&1; then
    result="$id\tSURVIVED\t$file:$at $old -> $new ($test)"
    [[ "$status" != waived* ]] || result+=" waived"
  elif [ $? -eq 124 ]; then
    result="$id\tTIMEOUT\t$file:$at $old -> $new ($test)"
  else
    result="$id\tKILLED\t$file:$at ($test)"
    rm -rf "$dir"
  fi
  echo -e "$result" | tee "$out/$id.result"
}

summary() {
  local id
  for id in "$@"; do
    cat "$out/$id.result" 2>/dev/null || echo -e "$id\tMISSING"
  done | sort -n > "$out/results.txt"
  local killed survived timeouts total waived
  killed=$(grep -c $'\tKILLED' "$out/results.txt" || true)
  survived=$(grep $'\tSURVIVED' "$out/results.txt" | grep -vc ' waived$' || true)
  waived=$(grep $'\tSURVIVED' "$out/results.txt" | grep -c ' waived$' || true)
  timeouts=$(grep -c $'\tTIMEOUT' "$out/results.txt" || true)
  total=$(grep -c . "$out/results.txt" || true)
  echo "mutants: $total run, $killed killed, $survived survived, $waived survived and waived, $timeouts timed out"
  grep $'\tSURVIVED' "$out/results.txt" | grep ' waived$' | sed 's/^/waived survivor: /' || true

  # a waived survivor is the only row that may pass without a kill
  [ "$total" -gt 0 ] && [ $(( killed + waived )) -eq "$total" ]
}

case ${1:-} in
  one) one "$2" ;;
  summary) shift; summary "$@" ;;
  *) echo "usage: run.sh one ID | run.sh summary ID..."; exit 2 ;;
esac
