#!/usr/bin/env bash
# Draw mutant lines and append them to the mutant table
#
# Usage: dv/mutants/draw.sh COUNT [SEED]
# Lines are drawn with shuf across the ten units, half from control logic.
# Existing rows are kept; a later draw only adds rows.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:?count}
seed=${2:-1}
table=dv/mutants/table.tsv
units="cmd idx issue rob deq pool spad ia flat ow"

# Fixed operator list: pattern@replacement, tried in this order
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  ' < @ <= '
  ' > @ >= '
  ' + @ - '
  " 1'b1@ 1'b0"
  " 1'b0@ 1'b1"
  " '1@ '0"
  " '0@ '1"
  ' & @ | '
  ' | @ & '
  '!@'
)

control_re='valid|ready|state|count|ptr|free|last|first|full|empty|grant|credit|busy|stall|_en|done|start'

[ -f "$table" ] || printf 'id\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
next_id=$(($(wc -l < "$table")))

candidates=$(mktemp)
for unit in $units; do
  for file in rtl/fsh_"$unit".sv rtl/fsh_"$unit"_*.sv; do
    [ -f "$file" ] || continue
    # Lines where an operator applies, leaving out declarations, loop headers and resets
    grep -n -E "( == | != | && | \|\| | < | > | \+ | 1'b[01]| '[01]| & | \| |!)" "$file" |
      grep -v -E '^[0-9]+:\s*(//|import|localparam|parameter|input|output|logic|typedef|for )' |
      grep -v -E '^[0-9]+:.*(\$(display|error|fatal)|rst_n)' |
      while IFS= read -r hit; do
        line=${hit%%:*}
        text=${hit#*:}
        if grep -q -E "$control_re" <<<"$text"; then kind=control; else kind=data; fi
        printf '%s\t%s\t%s\t%s\n' "$unit" "$file" "$line" "$kind"
      done || true
  done
done > "$candidates"

# The issuer is tested with the reorder buffer, the dequantizer with the pooling unit
unit_test() {
  case $1 in
    issue) echo rob ;;
    deq) echo pool ;;
    *) echo "$1" ;;
  esac
}

pick() {
  local unit=$1 kind=$2 n=$3
  awk -F'\t' -v u="$unit" -v k="$kind" '$1 == u && $4 == k' "$candidates" |
    shuf --random-source=<(yes "$seed-$unit-$kind") -n "$n"
}

# Spread the draw evenly over the units, alternating the control share
per_unit=$((count / 10))
index=0
for unit in $units; do
  control=$(((per_unit + 1 - index % 2) / 2))
  { pick "$unit" control "$control"; pick "$unit" data $((per_unit - control)); }
  index=$((index + 1))
done | while IFS=$'\t' read -r unit file line kind; do
  text=$(sed -n "${line}p" "$file")
  for op in "${operators[@]}"; do
    from=${op%%@*}
    to=${op#*@}
    if [[ "$text" == *"$from"* ]]; then
      new=${text/"$from"/"$to"}
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "m$next_id" "$file" "$line" "$kind" \
        "$text" "$new" "test-$(unit_test "$unit")" >> "$table"
      next_id=$((next_id + 1))
      break
    fi
  done
done
rm -f "$candidates"
echo "draw: table has $(($(wc -l < "$table") - 1)) rows"
