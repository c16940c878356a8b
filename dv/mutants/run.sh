#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test there.
# usage: run.sh TEST...   (only the rows whose test is named; a row is killed when its test fails)
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mutants
parallel=${MUTANT_JOBS:-3}
mkdir -p "$out"

one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 status=$7 text=$8
  local dir=$out/$id
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/syn" "$root/Makefile" "$dir/"
  local at
  if ! at=$(python3 "$root/dv/mutants/apply.py" "$dir/$file" "$line" "$old" "$new" "$text")
  then
    echo -e "$id\tGONE\t$file no longer holds: $text"
    return
  fi
  if ! make -C "$dir" --no-print-directory BUILD=build JOBS=2 "${test/unit-/unit-build-}" > "$dir/build.log" 2>&1; then
    echo -e "$id\tNOBUILD\t$file:$at"
    return
  fi
  if timeout 1800 make -C "$dir" --no-print-directory BUILD=build "${test/unit-/unit-run-}" > "$dir/run.log" 2>&1; then
    echo -e "$id\tSURVIVED\t$file:$at $old -> $new ($test)$([[ "$status" == waived* ]] && echo ' waived')"
  elif [ $? -eq 124 ]; then
    echo -e "$id\tTIMEOUT\t$file:$at $old -> $new ($test)"
  else
    echo -e "$id\tKILLED\t$file:$at ($test)"
    rm -rf "$dir"
  fi
}
export -f one
export root out

tests=" $* "
awk -F'\t' 'NR > 1' "$table" | while IFS=$'\t' read -r id file line class old new test status text; do
  [[ "$tests" == *" $test "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$status" "$text"
done | xargs -0 -n 8 -P "$parallel" bash -c 'one "$@"' _ | sort -n | tee "$out/results.txt"

killed=$(grep -c $'\tKILLED' "$out/results.txt" || true)
survived=$(grep $'\tSURVIVED' "$out/results.txt" | grep -vc ' waived$' || true)
timeouts=$(grep -c $'\tTIMEOUT' "$out/results.txt" || true)
total=$(grep -c . "$out/results.txt" || true)
echo "mutants: $total run, $killed killed, $survived survived, $timeouts timed out"
# a waived survivor is the only row that may pass without a kill
waived=$(grep $'\tSURVIVED' "$out/results.txt" | grep -c ' waived$' || true)
[ "$total" -gt 0 ] && [ $(( killed + waived )) -eq "$total" ]
