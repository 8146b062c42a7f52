#!/usr/bin/env bash
# Prove surviving mutant rows equivalent with eqy
#
# Usage: dv/mutants/equiv.sh ID...
# EQUIV_BUILDS lists the tested builds as "name PARAM=VALUE ...;" entries. Each row has
# its eqy set-up in dv/mutants/equiv/ID.eqy, whose first line names the module
# parameters that take the build's values. A row whose module takes none of them is
# proved once for every build. These are deliberate test bugs, applied to a copy.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
work=${BUILD:-build}/mutants-equiv
jobs=${EQUIV_JOBS:-2}
[ "$#" -gt 0 ] || { echo "mutants-equiv: no rows given"; exit 1; }
command -v eqy > /dev/null || { echo "mutants-equiv: eqy not found"; exit 1; }
mkdir -p "$work"
rm -f "$work"/*.result

# Prove one row on one build and record the verdict
prove() {
  local id=$1 label=$2 params=$3 config="$work/$id-$2.eqy" start=$SECONDS
  sed -e "s|@PARAMS@|$params|g" -e "s|@GATE@|$work/$id/gate|g" "dv/mutants/equiv/$id.eqy" > "$config"
  timeout "${EQUIV_TIMEOUT:-3600}" eqy -f -d "$work/$id-$label" "$config" > "$work/$id-$label.log" 2>&1
  local rc=$?
  local verdict
  if [ "$rc" = 0 ] && tail -n 1 "$work/$id-$label.log" | grep -q 'DONE (PASS, rc=0)'; then
    verdict=PASS
  elif [ "$rc" = 124 ]; then
    verdict="UNDECIDED, timed out"
  else
    verdict="FAIL ($(tail -n 1 "$work/$id-$label.log" | sed 's/^EQY [0-9:]* \[[^]]*\] //'))"
  fi
  echo "mutants-equiv: $id, $label: $verdict ($((SECONDS - start)) s, log $work/$id-$label.log)" |
    tee "$work/$id-$label.result"
}

IFS=';' read -r -a builds <<< "${EQUIV_BUILDS:-default}"
count=0
for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "mutants-equiv: $id not in $table" | tee "$work/$id-table.result"; continue; }
  IFS=$'\t' read -r _ file _ _ old new _ <<< "$row"
  [ -f "dv/mutants/equiv/$id.eqy" ] ||
    { echo "mutants-equiv: $id has no dv/mutants/equiv/$id.eqy" | tee "$work/$id-setup.result"; continue; }

  # Apply the row to a copy of its file, found by its text
  if [ "$(grep -c -x -F -- "$old" "$file")" != 1 ]; then
    echo "mutants-equiv: $id text not found exactly once in $file" | tee "$work/$id-setup.result"
    continue
  fi
  rm -rf "$work/$id" "$work/$id"-*
  mkdir -p "$work/$id/gate/$(dirname "$file")"
  python3 - "$file" "$work/$id/gate/$file" "$old" "$new" <<'PY'
import sys
source, target, old, new = sys.argv[1:]
lines = open(source).read().split("\n")
lines[lines.index(old)] = new
open(target, "w").write("\n".join(lines))
PY

  # Give the module the values of every build, or prove it once when it takes none
  names=$(sed -n '1s/^# parameters://p' "dv/mutants/equiv/$id.eqy")
  if [ -z "${names// /}" ]; then
    echo "mutants-equiv: $id, module has no build parameters, one proof for every build"
    runs=("all builds|")
  else
    runs=()
    for entry in "${builds[@]}"; do
      read -r label values <<< "$entry"
      [ -n "$label" ] || continue
      params=""
      for value in $values; do
        for name in $names; do
          [ "${value%%=*}" = "$name" ] && params="$params -G $value"
        done
      done
      runs+=("$label|$params")
    done
  fi
  for entry in "${runs[@]}"; do
    label=${entry%%|*}
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    echo "mutants-equiv: $id, $label:${entry#*|}"
    prove "$id" "${label// /-}" "${entry#*|}" &
    count=$((count + 1))
  done
done
wait

proved=$(cat "$work"/*.result 2> /dev/null | grep -c ': PASS (')
results=$(cat "$work"/*.result 2> /dev/null | wc -l)
echo "mutants-equiv: $results proofs, $proved proved, $((results - proved)) not proved"
[ "$results" -gt 0 ] && [ "$proved" -eq "$results" ] && [ "$results" -eq "$count" ]
