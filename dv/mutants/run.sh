#!/usr/bin/env bash
# Run the mutants of the given units against their tests
#
# Usage: dv/mutants/run.sh UNIT...
# Each mutant is applied to a copy of the sources in the build folder.
# These are deliberate test bugs; none of them is ever applied to the product.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
build=${BUILD:-build}/mutants
mkdir -p "$build"
[ -f "$table" ] || { echo "mutants: table missing"; exit 1; }
[ "$#" -gt 0 ] || { echo "mutants: no units given"; exit 1; }

survived=0
ran=0
while IFS=$'\t' read -r id file line kind old new test; do
  [ "$id" = id ] && continue
  unit=${test#test-}
  case " $* " in *" $unit "*) ;; *) continue ;; esac

  copy="$build/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$current" != "$old" ]; then
    echo "mutants: $id line changed in $file:$line, row must be reviewed"
    exit 1
  fi
  python3 - "$copy/$file" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY

  if ! (cd "$copy" && slang -q --top fsh_top -f rtl/fsh.f) > "$copy/build.log" 2>&1; then
    echo "mutants: $id does not build, row must leave the table"
    exit 1
  fi

  ran=$((ran + 1))
  echo "mutants: $id ($kind) $file:$line against $test"
  if make -C "$copy" --no-print-directory "$test" BUILD=build PYTHON="${PYTHON:-python3}" > "$copy/run.log" 2>&1; then
    echo "mutants: $id SURVIVED"
    survived=$((survived + 1))
  else
    echo "mutants: $id killed"
  fi
done < "$table"

echo "mutants: $ran run, $survived survived"
[ "$ran" -gt 0 ] || { echo "mutants: nothing ran"; exit 1; }
[ "$survived" -eq 0 ]
