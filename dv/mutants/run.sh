#!/usr/bin/env bash
# Run the mutant table against the tests that must catch each row
#
# Usage: dv/mutants/run.sh TEST...   (test names without the test- prefix)
# These are deliberate test bugs. Each one is applied to a copy of the
# sources in the build folder and never to the product.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
build=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-4}
mkdir -p "$build"
[ -f "$table" ] || { echo "mutants: table missing"; exit 1; }
[ "$#" -gt 0 ] || { echo "mutants: no tests given"; exit 1; }

# Apply one row to a fresh copy and run its test
run_row() {
  local id=$1 file=$2 line=$3 kind=$4 old=$5 new=$6 test=$7
  local copy="$build/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    echo "mutants: $id line $file:$line has changed" > "$build/$id.result"
    return
  fi
  python3 - "$copy/$file" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY

  if ! (cd "$copy" && slang -q --top fsh_top -f rtl/fsh.f) > "$copy/build.log" 2>&1; then
    echo "mutants: $id does not build" > "$build/$id.result"
    return
  fi
  # A wall-clock time-out is no kill, so it is reported as a row that could not run
  timeout "${MUTANT_TIMEOUT:-1800}" make -C "$copy" --no-print-directory "$test" BUILD=build \
    PYTHON="${PYTHON:-python3}" > "$copy/run.log" 2>&1
  case $? in
    0) echo "mutants: $id ($kind) $file:$line SURVIVED $test" > "$build/$id.result" ;;
    124) echo "mutants: $id timed out in $test" > "$build/$id.result" ;;
    *) echo "mutants: $id ($kind) $file:$line killed by $test" > "$build/$id.result" ;;
  esac
}

rm -f "$build"/*.result
ids=()
while IFS=$'\t' read -r id file line kind old new test; do
  [ "$id" = id ] && continue
  case " $* " in *" ${test#test-} "*) ;; *) continue ;; esac
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  echo "mutants: $id $file:$line against $test"
  run_row "$id" "$file" "$line" "$kind" "$old" "$new" "$test" &
  ids+=("$id")
done < "$table"
wait

# Survivors listed in survivors.tsv are waived or open known issues
ran=0
survived=0
listed=0
broken=0
for id in "${ids[@]}"; do
  result=$(cat "$build/$id.result" 2>/dev/null || echo "mutants: $id gave no result")
  state=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/survivors.tsv)
  case $result in
    *killed*) ran=$((ran + 1)) ;;
    *SURVIVED*)
      ran=$((ran + 1))
      if [ -n "$state" ]; then
        listed=$((listed + 1))
        result="$result ($state in dv/mutants/survivors.tsv)"
      else
        survived=$((survived + 1))
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
  echo "$result"
done

echo "mutants: ${#ids[@]} rows, $ran run, $survived unlisted survivors, $listed listed survivors, $broken could not run"
[ "${#ids[@]}" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
