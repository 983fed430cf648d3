#!/usr/bin/env bash
# Runs every self-checking test, one log each, and prints the tally.
# Test binaries are built first, then the tests run side by side.
# Tests named in dv/known_failing.txt are reported but do not fail the run.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
par=${TEST_JOBS:-$(nproc)}
mkdir -p "$build/logs" "$build/unit" "$build/results"
known=$(grep -v '^#' dv/known_failing.txt 2>/dev/null | awk '{print $1}')

# Binaries
targets=()
top=0
for t in "$@"; do
  case $t in
    unit-*) targets+=("$build/unit/${t#unit-}/Vtb") ;;
    top-*) top=1 ;;
  esac
done
[ "$top" -eq 1 ] && targets+=("$build/top/Vtb_top")
printf '%s\n' "${targets[@]}" | xargs -P "$par" -I{} \
  sh -c 'make --no-print-directory -s BUILD="$1" JOBS=2 "$2" >/dev/null 2>&1 || echo "build failed: $2"' _ "$build" {}

# Runs
run_one() {
  local build=$1 t=$2
  local log="$build/logs/$t.log"
  if make --no-print-directory -s BUILD="$build" "run-$t" >"$log" 2>&1 && grep -q '^TEST PASSED' "$log"; then
    echo pass >"$build/results/$t"
  else
    echo fail >"$build/results/$t"
  fi
}
export -f run_one
rm -f "$build"/results/*
printf '%s\n' "$@" | xargs -P "$par" -I{} bash -c 'run_one "$1" "$2"' _ "$build" {}

# Tally in the order given
passed=0; failed=0; xfail=0
for t in "$@"; do
  log="$build/logs/$t.log"
  if [ "$(cat "$build/results/$t" 2>/dev/null)" = pass ]; then
    echo "PASS  $t"; passed=$((passed + 1))
  elif echo "$known" | grep -qx "$t"; then
    echo "XFAIL $t (listed in dv/known_failing.txt)"; xfail=$((xfail + 1))
  else
    echo "FAIL  $t (see $log)"; tail -n 20 "$log" 2>/dev/null | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done
echo "known failing: $xfail"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
