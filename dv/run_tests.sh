#!/usr/bin/env bash
# Runs every self-checking test, one log each, and prints the tally.
# Tests named in dv/known_failing.txt are reported but do not fail the run.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build/logs"
known=$(grep -v '^#' dv/known_failing.txt 2>/dev/null | awk '{print $1}')
passed=0; failed=0; xfail=0; bad=""
for t in "$@"; do
  log="$build/logs/$t.log"
  if make --no-print-directory -s "run-$t" >"$log" 2>&1 && grep -q '^TEST PASSED' "$log"; then
    echo "PASS  $t"; passed=$((passed + 1))
  elif echo "$known" | grep -qx "$t"; then
    echo "XFAIL $t (listed in dv/known_failing.txt)"; xfail=$((xfail + 1))
  else
    echo "FAIL  $t (see $log)"; tail -n 20 "$log" | sed 's/^/      /'
    failed=$((failed + 1)); bad="$bad $t"
  fi
done
echo "known failing: $xfail"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
