#!/bin/sh
# Release-order proof tasks
#
# Usage: fml_rob_tasks.sh WORKDIR [SBY], run in dv/formal

set -u
dir=$1
sby=${2:-sby}

# List the tasks
tasks=$($sby --dumptasks fml_rob.sby) || { echo "fml_rob: cannot list the tasks"; exit 1; }
if [ -z "$tasks" ]; then
  echo "fml_rob: no tasks"
  exit 1
fi
rm -rf "$dir" "$dir"_*
mkdir -p "$dir"

# Build the model once, in a folder that sby sets up with the reduced package
echo "fml_rob: building the model"
started=$(date +%s)
unset FML_ROB_MODEL
if ! $sby -f --setup -d "${dir}_model" fml_rob.sby check > "${dir}_model.log" 2>&1 ||
  ! (cd "${dir}_model/src" && yosys -q -l ../model.log -p "script fml_rob_model.ys; write_rtlil ../model.il") \
    >> "${dir}_model.log" 2>&1; then
  tail -n 20 "${dir}_model.log"
  echo "ERROR 1 0" > "$dir/status"
  echo "fml_rob: model build failed"
  exit 1
fi
FML_ROB_MODEL=${dir}_model/model.il
export FML_ROB_MODEL

# Run the tasks, FML_ROB_JOBS at a time
# Wait for the oldest task when the limit is reached, because a script
# shell cannot count its jobs in a subshell
jobs=${FML_ROB_JOBS:-2}
running=""
for task in $tasks; do
  set -- $running
  if [ $# -ge "$jobs" ]; then
    wait "$1"
    shift
    running="$*"
  fi
  echo "fml_rob: task $task started"
  { $sby -f -d "${dir}_$task" fml_rob.sby "$task" > "${dir}_$task.log" 2>&1; echo $? > "${dir}_$task.rc"; } &
  running="$running $!"
done
wait

# Collect the results, keeping the first failure and its summary
result=PASS
code=0
wall=$(($(date +%s) - started))
total=0
for task in $tasks; do
  rc=$(cat "${dir}_$task.rc" 2> /dev/null || echo 1)
  status=$(cut -d' ' -f1 "${dir}_$task/status" 2> /dev/null)
  seconds=$(cut -d' ' -f3 "${dir}_$task/status" 2> /dev/null)
  [ -n "$status" ] || status=ERROR
  case $seconds in
    '' | *[!0-9]*) seconds=0 ;;
  esac
  total=$((total + seconds))
  echo "fml_rob: task $task $status in ${seconds}s (exit $rc)"
  if [ "$status" != PASS ] || [ "$rc" != 0 ]; then
    grep -E "Assert failed|summary|ERROR" "${dir}_$task.log" | tail -n 12
    if [ $result = PASS ]; then
      result=$status
      [ $result != PASS ] || result=ERROR
      code=$rc
      [ "$code" != 0 ] || code=1
    fi
  fi
done

# Write one status line for all tasks, in the form sby writes it, with the
# wall time from the model build to the last task
echo "$result $code $wall" > "$dir/status"
echo "fml_rob: $result, $(echo $tasks | wc -w) tasks, ${wall}s wall time, ${total}s in the tasks"
[ $result = PASS ]
