#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : run every proof and print one result line each
# ============================================================================
#
# Usage: run_formal.sh BUILD_DIR TIME_LIMIT JOBS FILE:TASK...

set -u

build_dir=$1
limit=$2
jobs=$3
shift 3

here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build_dir"

run_one() {
  local file=${1%%:*}
  local task=${1##*:}
  local dir=$build_dir/${file}_${task}
  local status
  local start=$SECONDS

  local code=0
  (cd "$here" && TMPDIR=/tmp timeout "$limit" sby -f -d "$dir" "$file.sby" "$task") \
    > "$build_dir/${file}_${task}.log" 2>&1 || code=$?
  status=$(awk '{print $1}' "$dir/status" 2> /dev/null)
  local took="$((SECONDS - start)) s"
  if [ "$status" = "PASS" ]; then
    echo "formal: $file $task PASS ($took)"
  elif [ -z "$status" ] && [ "$code" -eq 124 ]; then
    echo "formal: $file $task FAIL (no result within $limit s)"
  elif [ -z "$status" ]; then
    echo "formal: $file $task FAIL (no result, exit status $code, ${file}_${task}.log)"
  else
    echo "formal: $file $task FAIL ($status, $took)"
  fi
}
export -f run_one
export build_dir limit here

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | tee "$build_dir/summary.txt"

total=$#
passed=$(grep -c ' PASS (' "$build_dir/summary.txt")
echo "formal: $passed of $total passed"
[ "$passed" -eq "$total" ]
