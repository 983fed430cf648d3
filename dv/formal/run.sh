#!/usr/bin/env bash
# Runs every SymbiYosys task of this folder side by side and fails unless all pass.
set -u
cd "$(dirname "$0")"
export FORMAL_OUT=${BUILD:-../../build}/formal
mkdir -p "$FORMAL_OUT"

# One sby process per task, so FORMAL_JOBS bounds the cores in use. Each task
# gets its own work folder through -d, because with --prefix the tasks of one
# file share a status database, which breaks when they start together.
run_one() {
  local job=$1 task=$2 name=$1
  [ "$task" = - ] && task= || name=${job}_$task
  # A status left from an earlier run must not count
  rm -rf "${FORMAL_OUT:?}/$name" "$FORMAL_OUT/$name.time"
  TIMEFORMAT='%R %U %S'
  { time sby -f -j 1 -d "$FORMAL_OUT/$name" "$job.sby" $task >"$FORMAL_OUT/$name.log" 2>&1; } \
    2>"$FORMAL_OUT/$name.time"
}
export -f run_one

names=()
pairs=()
for sby_file in ./*.sby; do
  job=$(basename "$sby_file" .sby)
  tasks=$(sby --dumptasks "$sby_file")
  for task in ${tasks:--}; do
    pairs+=("$job" "$task")
    [ "$task" = - ] && names+=("$job") || names+=("${job}_$task")
  done
done
printf '%s\n' "${pairs[@]}" | xargs -n 2 -P "${FORMAL_JOBS:-4}" bash -c 'run_one "$1" "$2"' _

# Tally, with wall and CPU seconds
failed=0
for name in "${names[@]}"; do
  status=$(awk '{print $1}' "$FORMAL_OUT/$name/status" 2>/dev/null)
  if [ "$status" = PASS ]; then
    awk -v name="$name" '{printf "PASS  %-24s %5.0f s wall %5.0f s CPU\n", name, $1, $2 + $3}' \
      "$FORMAL_OUT/$name.time"
  else
    echo "FAIL  $name: ${status:-no status} (see $FORMAL_OUT/$name.log)"
    grep -E 'failed assertion|Unreached cover|ERROR' "$FORMAL_OUT/$name.log" | head -n 5 | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done
[ "$failed" -eq 0 ]
