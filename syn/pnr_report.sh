#!/usr/bin/env bash
# usage: syn/pnr_report.sh TOP REPORTS_DIR LOGS_DIR
set -euo pipefail

top=$1
reports=$2
logs=$3
status=0

fail() {
  echo "FAIL $*"
  status=1
}

need() {
  [[ -s $1 ]] || { echo "FAIL missing report $1"; exit 1; }
}

need "$reports/synth_stat.txt"
need "$reports/6_signoff.rpt"
need "$logs/5_2_route.log"

# cells after synthesis, the total of the hierarchy when the top was mapped by module
cells=$(awk '/^=== design hierarchy ===/ { hier = 1 } hier && $NF == top && $1 ~ /^[0-9]+$/ { print $1; exit }' \
  top="$top" "$reports/synth_stat.txt")
[[ -n $cells ]] || cells=$(awk '/^ *[0-9]+ +[0-9.eE+]+ +cells$/ { n = $1 } END { if (n != "") print n }' \
  "$reports/synth_stat.txt")
[[ $cells =~ ^[0-9]+$ ]] || { echo "FAIL no cell count in $reports/synth_stat.txt"; exit 1; }
echo "cells after synthesis: $cells"

# router violations after the last iteration of the detailed router
drc=$(sed -n 's/.*Number of violations = \([0-9]*\)\.*$/\1/p' "$logs/5_2_route.log" | tail -1)
[[ $drc =~ ^[0-9]+$ ]] || { echo "FAIL no violation count in $logs/5_2_route.log"; exit 1; }
echo "router DRC violations: $drc"
((drc == 0)) || fail "router DRC violations $drc"

# routing and slack per corner
corners=0
resets=0
clears=
seen_end=0
number='-?[0-9]+\.[0-9]+'
while read -r key rest; do
  case $key in
    signal_nets)
      [[ $rest =~ ^[0-9]+$ ]] || { echo "FAIL unreadable line: $key $rest"; exit 1; }
      echo "signal nets: $rest"
      ;;
    unrouted_nets)
      [[ $rest =~ ^[0-9]+$ ]] || { echo "FAIL unreadable line: $key $rest"; exit 1; }
      echo "unrouted nets: $rest"
      ((rest == 0)) || fail "unrouted nets $rest"
      ;;
    async_pins)
      [[ $rest =~ ^[0-9]+$ ]] || { echo "FAIL unreadable line: $key $rest"; exit 1; }
      clears=$rest
      echo "asynchronous set and clear pins: $clears"
      ;;
    corner)
      pattern="^([A-Z]+) setup_ws ($number) setup_tns ($number) hold_ws ($number) hold_tns ($number)$"
      [[ $rest =~ $pattern ]] || { echo "FAIL unreadable line: $key $rest"; exit 1; }
      name=${BASH_REMATCH[1]}
      setup=${BASH_REMATCH[2]}
      hold=${BASH_REMATCH[4]}
      echo "corner $name: setup worst ${setup} ps (total ${BASH_REMATCH[3]} ps), hold worst ${hold} ps (total ${BASH_REMATCH[5]} ps)"
      [[ $setup == -* ]] && fail "negative setup slack at $name"
      [[ $hold == -* ]] && fail "negative hold slack at $name"
      corners=$((corners + 1))
      ;;
    async)
      [[ -n $clears ]] || { echo "FAIL async line before async_pins: $key $rest"; exit 1; }
      pattern="^([A-Z]+) recovery_ws ($number|none) removal_ws ($number|none) checked_pins ([0-9]+)$"
      [[ $rest =~ $pattern ]] || { echo "FAIL unreadable line: $key $rest"; exit 1; }
      name=${BASH_REMATCH[1]}
      recovery=${BASH_REMATCH[2]}
      removal=${BASH_REMATCH[3]}
      checked=${BASH_REMATCH[4]}
      if ((clears == 0)); then
        [[ $recovery == none && $removal == none && $checked == 0 ]] \
          || { echo "FAIL recovery or removal figure without asynchronous pins: $key $rest"; exit 1; }
        echo "corner $name: no asynchronous set or clear pin, so no recovery or removal check"
      else
        [[ $recovery != none && $removal != none ]] || fail "no recovery or removal check at $name"
        echo "corner $name: recovery worst ${recovery} ps, removal worst ${removal} ps, $checked of $clears pins checked"
        [[ $recovery == -* ]] && fail "negative recovery slack at $name"
        [[ $removal == -* ]] && fail "negative removal slack at $name"
        ((checked == clears)) || fail "$((clears - checked)) asynchronous pins without a recovery check at $name"
      fi
      resets=$((resets + 1))
      ;;
    end)
      seen_end=1
      ;;
    *)
      echo "FAIL unreadable line: $key $rest"
      exit 1
      ;;
  esac
done < "$reports/6_signoff.rpt"

((seen_end == 1)) || { echo "FAIL $reports/6_signoff.rpt is cut off"; exit 1; }
((corners == 2)) || fail "expected two corners, found $corners"
((resets == 2)) || fail "expected recovery and removal at two corners, found $resets"

exit $status
