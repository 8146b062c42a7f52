#!/usr/bin/env bash
# Run the mutant table against the tests that must catch each row
#
# Usage: dv/mutants/run.sh TEST...   (test groups without the test- prefix; a row
# whose test is test-top-case/BUILD/CASE belongs to the group top-case)
# MUTANT_IDS, when set, limits the run to the listed rows.
# These are deliberate test bugs. Each one is applied to a copy of the
# sources in the build folder and never to the product.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
removed=dv/mutants/removed.tsv
survivors=dv/mutants/survivors.tsv
build_dir=${BUILD:-build}
build=$build_dir/mutants
jobs=${MUTANT_JOBS:-2}
mkdir -p "$build"

# Compile through ccache where it is installed. Rows of one unit differ in one line,
# so most of their testbench objects are the same and come from the cache.
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
fi
export CCACHE_DIR=${CCACHE_DIR:-$PWD/$build_dir/ccache}
echo "mutants: compiler cache ${OBJCACHE:-off}"

[ -f "$table" ] || { echo "mutants: table missing"; exit 1; }
[ -f "$survivors" ] || { echo "mutants: survivor list missing"; exit 1; }
[ "$#" -gt 0 ] || { echo "mutants: no tests given"; exit 1; }
[ -x /usr/bin/time ] || { echo "mutants: /usr/bin/time missing"; exit 1; }

# Find every row's line again, because the RTL moves under the table. A row whose
# text left its line but occurs exactly once in the same file is moved to it. A row
# whose text is gone or ambiguous leaves the table for the removed list with its reason.
relocate() {
  local id file line kind old new test start count found reason
  local kept moved=0
  kept=$(mktemp)
  while IFS= read -r row; do
    IFS=$'\t' read -r id file line kind old new test start <<<"$row"
    if [ "$id" = id ] || [[ "$row" == "#"* ]] || [ "$(sed -n "${line}p" "$file" 2>/dev/null)" = "$old" ]; then
      printf '%s\n' "$row" >> "$kept"
      continue
    fi
    count=0
    [ -f "$file" ] && count=$(grep -c -x -F -- "$old" "$file")
    if [ "$count" = 1 ]; then
      found=$(grep -n -x -F -- "$old" "$file" | cut -d: -f1)
      echo "mutants: $id moved from $file:$line to $file:$found"
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$found" "$kind" "$old" "$new" "$test" "$start" >> "$kept"
      moved=$((moved + 1))
      continue
    fi
    if [ ! -f "$file" ]; then
      reason="The file $file was removed."
    elif [ "$count" = 0 ]; then
      reason="The line was changed or deleted, so its text no longer occurs in $file."
    else
      reason="The text now occurs $count times in $file, so the row cannot be placed."
    fi
    echo "mutants: $id gone from $file:$line. $reason"
    [ -f "$removed" ] || printf 'id\tfile\tline\tkind\told\tnew\ttest\treason\n' > "$removed"
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$kind" "$old" "$new" "$test" \
      "$reason" >> "$removed"
    gone=$((gone + 1))
  done < "$table"
  if [ "$moved" -gt 0 ] || [ "$gone" -gt 0 ]; then
    cat "$kept" > "$table"
    echo "mutants: $moved rows moved and $gone rows gone, $table updated"
  fi
  rm -f "$kept"
}

# Run one test in the copy and set verdict to killed, survived, timeout, build or broken.
# A kill needs the failing check of a run, so a make, model or generator failure is none.
run_test() {
  local copy=$1 log=$2
  shift 2
  run_make "$copy" "$log" "$@"

  # Run once more when Verilator's inner make lost its children, which has been seen
  # on a loaded machine and says nothing about the row
  if [ "$verdict" = broken ] && grep -q 'wait: No child processes' "$log"; then
    echo "mutants: make lost its child processes in $log, running it once more"
    mv "$log" "$log.lost"
    run_make "$copy" "$log" "$@"
    cat "$log.lost" "$log" > "$log.both" && mv "$log.both" "$log"
  fi
}

run_make() {
  local copy=$1 log=$2
  shift 2
  /usr/bin/time -f '%U %S' -o "$log.time" timeout "${MUTANT_TIMEOUT:-3600}" make -C "$copy" \
    --no-print-directory "$@" BUILD=build PYTHON="${PYTHON:-python3}" STOP_ON_ERROR=1 \
    MUTANT_VLT_FLAGS="$vlt_flags" TOP_OPT= > "$log" 2>&1
  local rc=$?
  cpu=$(tail -n 1 "$log.time" | awk -v cpu="$cpu" '{ printf "%.0f", cpu + $1 + $2 }')
  check=$(grep -E '^FAIL [a-z_-]+|^top-case: [^ ]+: FAIL exit [0-9]' "$log" |
    grep -v -E 'reference model|vectors|generator|differs from|not listed' | head -n 1)
  if [ "$rc" = 0 ]; then
    verdict=survived
  elif [ "$rc" = 124 ] || grep -q -E '^top-case: [^ ]+: FAIL exit 124,' "$log"; then
    verdict=timeout
  elif grep -q -E '^FAIL [a-z_-]+: (build( [a-z_]+)?|[a-z]+ build)$|build failed|FAIL \(build\)|^%Error: Exiting due to' "$log"; then
    verdict=build
  elif [ -n "$check" ]; then
    verdict=killed
  else
    verdict=broken
  fi
}

# Apply one row to a fresh copy and run its test, from the start part where the row names one
run_row() {
  local id=$1 file=$2 line=$3 kind=$4 old=$5 new=$6 test=$7 start=$8
  local copy="$build/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./.git --exclude='./build*' --exclude="./$build_dir" -cf - . | tar -C "$copy" -xf -

  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    echo "mutants: $id line $file:$line has changed during the run" > "$build/$id.result"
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

  # Compile without C++ optimization, because most rows end in their first few thousand
  # cycles. Split the C++ into eight files rather than two where other rows of the group
  # follow, so that a later row recompiles only the files that hold its changed module.
  vlt_flags='-MAKEFLAGS OPT_FAST=-O0'
  [ "$(awk -F'\t' -v t="$test" '$7 == t' "$table" | wc -l)" -gt 1 ] && vlt_flags="--output-groups 8 $vlt_flags"

  # A wall-clock time-out is no kill, so it is reported as a row that could not run.
  # The limit covers a tb_top build on a loaded two-core machine, because the
  # testbench's own cycle watchdog ends a hung simulation long before it.
  # A row is killed at its first failing check, so the unit testbenches stop there
  # (STOP_ON_ERROR=1) and the group's later builds and runs are skipped.
  local began=$SECONDS ran=$test cpu=0
  if [ "$start" != - ]; then
    ran="$test $start"
    run_test "$copy" "$copy/run.log" "$test" $start
    # Fall back to the whole group when the start part no longer kills
    if [ "$verdict" = survived ]; then
      mv "$copy/run.log" "$copy/start.log"
      echo "mutants: $id passed $test $start, running the whole group"
      ran="$test after $start passed"
      run_test "$copy" "$copy/run.log" "$test"
      cat "$copy/start.log" "$copy/run.log" > "$copy/both.log"
      mv "$copy/both.log" "$copy/run.log"
    fi
  else
    run_test "$copy" "$copy/run.log" "$test"
  fi
  local took=$((SECONDS - began))

  case $verdict in
    killed) echo "mutants: $id ($kind) $file:$line killed by $ran (${took} s, $cpu s CPU): $check" > "$build/$id.result" ;;
    survived) echo "mutants: $id ($kind) $file:$line SURVIVED $ran (${took} s, $cpu s CPU)" > "$build/$id.result" ;;
    timeout) echo "mutants: $id timed out in $ran" > "$build/$id.result" ;;
    build) echo "mutants: $id does not build in $ran" > "$build/$id.result" ;;
    *) echo "mutants: $id gave no verdict in $ran, see $build/$id.log" > "$build/$id.result" ;;
  esac

  # Keep the log and drop the copy, whose testbench builds take most of the disk
  mv "$copy/run.log" "$build/$id.log"
  rm -rf "$copy"
}

echo "mutants: checking the table lines against the RTL"
gone=0
relocate

rm -f "$build"/*.result
ids=()
while IFS=$'\t' read -r id file line kind old new test start; do
  group=${test#test-}
  case " $* " in *" ${group%%/*} "*) ;; *) continue ;; esac
  if [ -n "${MUTANT_IDS:-}" ]; then
    case " $MUTANT_IDS " in *" $id "*) ;; *) continue ;; esac
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  start=${start:--}
  echo "mutants: $id $file:$line against $test$([ "$start" = - ] || echo " from $start")"
  run_row "$id" "$file" "$line" "$kind" "$old" "$new" "$test" "$start" &
  ids+=("$id")
done < <(
  # Take one row of each test in turn, so that the first build of a unit is in the
  # compiler cache before the next row of that unit starts
  awk -F'\t' '$1 ~ /^m[0-9]+$/ { print ++seen[$7] "\t" NR "\t" $0 }' "$table" |
    sort -t$'\t' -k1,1n -k2,2n | cut -f3-
)
wait

# Survivors listed in survivors.tsv are waived, proved equivalent or open known issues
ran=0
survived=0
listed=0
broken=0
for id in "${ids[@]}"; do
  result=$(cat "$build/$id.result" 2>/dev/null || echo "mutants: $id gave no result")
  state=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$survivors")
  case $result in
    *killed*) ran=$((ran + 1)) ;;
    *SURVIVED*)
      ran=$((ran + 1))
      if [ -n "$state" ]; then
        listed=$((listed + 1))
        result="$result ($state in $survivors)"
      else
        survived=$((survived + 1))
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
  echo "$result"
done

echo "mutants: ${#ids[@]} rows, $ran run, $survived unlisted survivors, $listed listed survivors, $broken could not run, $gone gone from the table"
[ "${#ids[@]}" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
