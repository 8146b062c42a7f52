#!/usr/bin/env bash
# Draw mutant lines and append them to the mutant table
#
# Usage: dv/mutants/draw.sh COUNT [SEED] [SINCE]
# Lines are drawn with shuf across the units, half from control logic.
# With SINCE, a revision, only lines changed since it are drawn, spread over
# the units that changed. Existing rows are kept; a later draw only adds rows.
# DRAW_UNITS replaces the unit list, for a draw over the files of a unit's
# parts (hot_fill takes rtl/fsh_hot_fill.sv and rtl/fsh_hot_fill_*.sv).
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:?count}
seed=${2:-1}
since=${3:-}
table=dv/mutants/table.tsv
removed=dv/mutants/removed.tsv
units=${DRAW_UNITS:-cmd idx issue rob deq pool spad ia flat ow hot}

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

[ -f "$table" ] || printf '# Deliberate test bugs, each applied to a copy of the RTL and never to the product\nid\tfile\tline\tkind\told\tnew\ttest\n' > "$table"

# Number new rows past every id used so far, removed rows included, so no id is reused
next_id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n }
  END { print max + 1 }' "$table" $([ -f "$removed" ] && echo "$removed"))

rows_before=$(grep -c '^m' "$table")
candidates=$(mktemp)
for unit in $units; do
  for file in rtl/fsh_"$unit".sv rtl/fsh_"$unit"_*.sv; do
    [ -f "$file" ] || continue
    # List the lines changed since the given revision
    if [ -n "$since" ]; then
      changed=$(git diff -U0 "$since" -- "$file" |
        awk '/^@@/ { split($3, a, ","); n = (a[2] == "") ? 1 : a[2]
                     for (i = 0; i < n; i++) print substr(a[1], 2) + i }')
      [ -n "$changed" ] || continue
    fi
    # List the guards of elaboration checks, which fire on every build once inverted
    guards=$(awk '/begin : g_[a-z_]+_check/ { print NR; if ($0 ~ /^[ \t]*begin :/) print NR - 1 }' "$file")
    # Lines where an operator applies, leaving out declarations, loop headers, resets and guards
    grep -n -E "( == | != | && | \|\| | < | > | \+ | 1'b[01]| '[01]| & | \| |!)" "$file" |
      grep -v -E '^[0-9]+:\s*(//|import|localparam|parameter|input|output|logic|typedef|for )' |
      grep -v -E '^[0-9]+:.*(\$(display|error|fatal)|rst_n)' |
      while IFS= read -r hit; do
        line=${hit%%:*}
        text=${hit#*:}
        grep -q -x -F "$line" <<<"$guards" && continue
        if [ -n "$since" ]; then
          grep -q -x -F "$line" <<<"$changed" || continue
        fi
        # Skip a line already in the table and a line whose text is not unique in its file,
        # because the run finds a moved row again by its text
        awk -F'\t' -v f="$file" -v t="$text" '$2 == f && $5 == t { found = 1 } END { exit !found }' \
          "$table" && continue
        [ "$(grep -c -x -F -- "$text" "$file")" = 1 ] || continue
        if grep -q -E "$control_re" <<<"$text"; then kind=control; else kind=data; fi
        printf '%s\t%s\t%s\t%s\n' "$unit" "$file" "$line" "$kind"
      done || true
  done
done > "$candidates"

# The issuer is tested with the reorder buffer, the dequantizer with the pooling unit,
# and the cache's parts with the cache
unit_test() {
  case $1 in
    issue) echo rob ;;
    deq) echo pool ;;
    hot_*) echo hot ;;
    *) echo "$1" ;;
  esac
}

# Turn a seed string into a byte stream for shuf. Text repeated by yes gives shuf too
# little variation, so different seeds would mostly draw the same lines.
seeded() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

pick() {
  local unit=$1 kind=$2 n=$3
  [ "$n" -gt 0 ] || return 0
  awk -F'\t' -v u="$unit" -v k="$kind" '$1 == u && $4 == k' "$candidates" |
    shuf --random-source=<(seeded "$seed-$unit-$kind") -n "$n"
}

# Draw from changed units only when a revision is given
if [ -n "$since" ]; then
  units=$(for unit in $units; do
    if awk -F'\t' -v u="$unit" '$1 == u { found = 1 } END { exit !found }' "$candidates"; then
      echo "$unit"
    fi
  done | xargs)
  echo "draw: lines changed since $since in units: $units"
fi
unit_count=$(wc -w <<<"$units")
[ "$unit_count" -gt 0 ] || { echo "draw: no candidate lines"; exit 1; }

# Spread the draw evenly over the units, alternating the control share. The rows
# left over when the count is not a multiple of the unit count go to units chosen
# by the seed.
per_unit=$((count / unit_count))
extra_units=" $(printf '%s\n' $units | shuf --random-source=<(seeded "$seed-units") -n $((count % unit_count)) | xargs) "
index=0
for unit in $units; do
  rows=$per_unit
  [[ "$extra_units" == *" $unit "* ]] && rows=$((rows + 1))
  control=$(((rows + 1 - index % 2) / 2))
  picked=$({ pick "$unit" control "$control"; pick "$unit" data $((rows - control)); })

  # Fill up from the other kind when one kind has too few lines left
  short=$((rows - $(grep -c . <<<"$picked" || true)))
  if [ "$short" -gt 0 ]; then
    picked+=$'\n'$(grep -v -x -F -f <(echo "$picked") "$candidates" |
      awk -F'\t' -v u="$unit" '$1 == u' | shuf --random-source=<(seeded "$seed-$unit-fill") -n "$short")
  fi
  grep . <<<"$picked" || true
  index=$((index + 1))
done | while IFS=$'\t' read -r unit file line kind; do
  text=$(sed -n "${line}p" "$file")
  for op in "${operators[@]}"; do
    from=${op%%@*}
    to=${op#*@}
    if [[ "$text" == *"$from"* ]]; then
      new=${text/"$from"/"$to"}
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "m$next_id" "$file" "$line" "$kind" \
        "$text" "$new" "test-$(unit_test "$unit")" >> "$table"
      next_id=$((next_id + 1))
      break
    fi
  done
done
rm -f "$candidates"
added=$(($(grep -c '^m' "$table") - rows_before))
echo "draw: added $added of $count rows, table has $(grep -c '^m' "$table") rows"
[ "$added" -eq "$count" ] || { echo "draw: too few candidate lines left"; exit 1; }
