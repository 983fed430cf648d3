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

run_one() {
  local build=$1 out=$2 test=$3 seed=$4
  local log="$out/$test.$seed.log"
  if make --no-print-directory -s BUILD="$build" RUN_ONLY=1 SEED="$seed" "run-top-$test" >"$log" 2>&1 &&
     grep -q '^TEST PASSED' "$log"; then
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
printf '%s\n' "${runs[@]}" | xargs -P "$par" -L 1 bash -c 'run_one "$1" "$2" "$3" "$4"' _ "$build" "$out"

# Tally
passed=0; failed=0; xfail=0
for run in "${runs[@]}"; do
  set -- $run
  name="$1.$2"
  if [ "$(cat "$out/$name.result" 2>/dev/null)" = pass ]; then
    passed=$((passed + 1))
  elif echo "$known" | grep -qx "$name"; then
    echo "XFAIL $1 seed $2 (listed in dv/regress_known.txt)"; xfail=$((xfail + 1))
  else
    echo "FAIL  $1 seed $2 (see $out/$name.log)"
    grep -m 3 -E 'ERROR|Error|FAIL|Assertion' "$out/$name.log" | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done
echo "known failing: $xfail"
echo "$passed of ${#runs[@]} runs passed, $failed failed"
[ "$failed" -eq 0 ]
