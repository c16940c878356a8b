#!/usr/bin/env bash
# Draw mutant lines and append them to the mutant table.
# usage: draw.sh SEED COUNT TEST FILE[:FIRST-LAST]...
# Half of the draw comes from control lines (handshakes, state, decisions), half from the rest.
# CONTROL=N takes N control lines instead, and a line range limits a file to one part of it.
set -euo pipefail
seed=$1 count=$2 test=$3
shift 3
table=$(dirname "$0")/mutants.tsv
[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\tstatus\ttext\n' > "$table"
next=$(awk -F'\t' 'NR > 1 && $1 + 0 > max { max = $1 + 0 } END { print max + 1 }' "$table")

# fixed operator list, tried in order on each drawn line
olds=(' == ' ' != ' ' && ' ' || ' "1'b1" "1'b0" ' + ' ' - ' ' & ' ' | ' ' ^ ' "'0" '!' '~')
news=(' != ' ' == ' ' || ' ' && ' "1'b0" "1'b1" ' - ' ' + ' ' | ' ' & ' ' & ' "'1" '' '')

candidates() {
  for spec in "$@"; do
    f=${spec%%:*} first=1 last=0
    if [[ "$spec" == *:* ]]; then
      range=${spec#*:} first=${range%-*} last=${range#*-}
    fi
    awk -v f="$f" -v first="$first" -v last="$last" '
      NR < first || (last > 0 && NR > last) { next }
      /^[[:space:]]*(\/\/|`|logic|input|output|localparam|parameter|typedef|import|module|endmodule|end|begin|else[[:space:]]*begin|\)|\(|[a-z_]+[[:space:]]*:[[:space:]]*assert)/ { next }
      /(rst_n|for \(|SOL_ASSERT|\$display|\$error|\|->|\|=>|\$past|\$stable|\$onehot)/ { next }
      /(==|!=|&&|\|\||1'"'"'b[01]| \+ | - | & | \| | \^ |'"'"'0|!|~)/ { print f "\t" NR "\t" $0 }
    ' "$f"
  done
}

rand() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

pick() {
  shuf -n "$1" --random-source=<(rand)
}

all=$(candidates "$@")
control=$(grep -E $'\t.*(valid|ready|state|grant|busy|full|empty|pending|credit|if \\(|case)' <<<"$all" || true)
other=$(grep -v -E $'\t.*(valid|ready|state|grant|busy|full|empty|pending|credit|if \\(|case)' <<<"$all" || true)
half=${CONTROL:-$(( count / 2 ))}
drawn=$( { pick "$half" <<<"$control"; pick $(( count - half )) <<<"$other"; } )

while IFS=$'\t' read -r file line text; do
  [ -n "$file" ] || continue
  class=data
  grep -qE '(valid|ready|state|grant|busy|full|empty|pending|credit|if \(|case)' <<<"$text" && class=control
  for k in "${!olds[@]}"; do
    old=${olds[$k]} new=${news[$k]}
    [ "$old" = '!' ] && { [[ "$text" =~ \![^=] ]] || continue; }
    if [[ "$text" == *"$old"* ]]; then
      stripped=$(sed -E 's/^[[:space:]]+|[[:space:]]+$//g' <<<"$text")
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$class" "$old" "$new" "$test" "new" "$stripped" >> "$table"
      next=$(( next + 1 ))
      break
    fi
  done
done <<<"$drawn"
