#!/usr/bin/env bash
# Runs every top-level test on several seeds and prints the tally.
# Usage: regress.sh "SEEDS" "LONG_SEEDS" TEST...
# Each test runs on every seed of SEEDS, and the stress_long tests also on
# LONG_SEEDS. The top binary is built once. A failing run listed in
# dv/regress_known.txt (test and seed) is reported but does not fail the run.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
par=${TEST_JOBS:-$(nproc)}
limit=${RUN_TIMEOUT:-1800}
seeds=$1
long_seeds=$2
shift 2
out=$build/regress
mkdir -p "$out"
rm -f "$out"/*.log "$out"/*.result
known=$(grep -v '^#' dv/regress_known.txt 2>/dev/null | awk 'NF >= 2 {print $1 "." $2}')

if ! make --no-print-directory -s BUILD="$build" JOBS="${JOBS:-2}" "$build/top/Vtb_top" >"$out/build.log" 2>&1; then
  echo "build failed: $build/top/Vtb_top"
  tail -n 40 "$out/build.log"
  exit 1
fi

# A run passes only if it exits cleanly within the limit and prints TEST PASSED.
# timeout signals its whole process group, so the simulator under make goes too.
run_one() {
  local build=$1 out=$2 limit=$3 test=$4 seed=$5
  local log="$out/$test.$seed.log"
  timeout -k 30 "$limit" make --no-print-directory -s BUILD="$build" RUN_ONLY=1 SEED="$seed" "run-top-$test" >"$log" 2>&1
  local status=$?
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "regress: timed out after $limit s" >>"$log"
    echo timeout >"$out/$test.$seed.result"
  elif [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo pass >"$out/$test.$seed.result"
  else
    echo fail >"$out/$test.$seed.result"
  fi
}
export -f run_one

# Runs seed by seed, so that a run cut short leaves whole seeds behind it. The
# long tests of a seed go first, so they do not finish last alone.
runs=()
for seed in $seeds; do
  for test in "$@"; do
    case $test in stress_long_*) runs+=("$test $seed") ;; esac
  done
  for test in "$@"; do
    case $test in stress_long_*) ;; *) runs+=("$test $seed") ;; esac
  done
done
for seed in $long_seeds; do
  for test in "$@"; do
    case $test in stress_long_*) runs+=("$test $seed") ;; esac
  done
done
printf '%s\n' "${runs[@]}" | xargs -P "$par" -L 1 bash -c 'run_one "$1" "$2" "$3" "$4" "$5"' _ "$build" "$out" "$limit"

# Tally, where a run with no result or no log fails
passed=0; failed=0; xfail=0; xpass=0
for run in "${runs[@]}"; do
  set -- $run
  name="$1.$2"
  result=$(cat "$out/$name.result" 2>/dev/null)
  [ -f "$out/$name.log" ] || result="no log"
  listed=no
  echo "$known" | grep -Fqx "$name" && listed=yes
  if [ "$result" = pass ] && [ $listed = yes ]; then
    echo "XPASS $1 seed $2 passes but is listed in dv/regress_known.txt"; xpass=$((xpass + 1))
    passed=$((passed + 1))
  elif [ "$result" = pass ]; then
    passed=$((passed + 1))
  elif [ $listed = yes ]; then
    echo "XFAIL $1 seed $2 (${result:-no result}, listed in dv/regress_known.txt)"; xfail=$((xfail + 1))
  else
    echo "FAIL  $1 seed $2 (${result:-no result}, see $out/$name.log)"
    grep -m 3 -E 'ERROR|Error|FAIL|Assertion|fatal|watchdog|timed out' "$out/$name.log" 2>/dev/null | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done
echo "known failing: $xfail, listed but passing: $xpass"
echo "$passed of ${#runs[@]} runs passed, $failed failed, in $SECONDS s"
[ "$failed" -eq 0 ]
