#!/usr/bin/env bash
# Runs every self-checking test, one log each, and prints the tally.
# Each test binary is built once, then the tests run side by side. A test whose
# binary did not build is not run and fails with the tail of the build log,
# even when dv/known_failing.txt lists it. Other listed failures are reported
# but do not fail the run.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
par=${TEST_JOBS:-$(nproc)}
mkdir -p "$build/logs" "$build/unit" "$build/results" "$build/builds"
known=$(grep -v '^#' dv/known_failing.txt 2>/dev/null | awk '{print $1}')

# Binary of a test: unit-NAME has its own, every top-NAME shares one
binary_of() {
  case $1 in
    unit-*) echo "$1" ;;
    top-*) echo top ;;
  esac
}

target_of() {
  local build=$1 binary=$2
  case $binary in
    unit-*) echo "$build/unit/${binary#unit-}/Vtb" ;;
    top) echo "$build/top/Vtb_top" ;;
  esac
}

build_one() {
  local build=$1 binary=$2
  local target
  target=$(target_of "$build" "$binary")
  if make --no-print-directory -s BUILD="$build" JOBS="${JOBS:-2}" "$target" >"$build/builds/$binary.log" 2>&1; then
    echo ok >"$build/builds/$binary"
  else
    echo failed >"$build/builds/$binary"
  fi
}

run_one() {
  local build=$1 t=$2
  local log="$build/logs/$t.log"
  local binary
  binary=$(binary_of "$t")
  if [ -n "$binary" ] && [ "$(cat "$build/builds/$binary" 2>/dev/null)" != ok ]; then
    {
      echo "not run: $(target_of "$build" "$binary") did not build"
      tail -n 40 "$build/builds/$binary.log" 2>/dev/null
    } >"$log"
    echo unbuilt >"$build/results/$t"
  elif make --no-print-directory -s BUILD="$build" RUN_ONLY=1 "run-$t" >"$log" 2>&1 &&
       grep -q '^TEST PASSED' "$log"; then
    echo pass >"$build/results/$t"
  else
    echo fail >"$build/results/$t"
  fi
}
export -f binary_of target_of build_one run_one

# Binaries, one build each
declare -A wanted=()
for t in "$@"; do
  binary=$(binary_of "$t")
  [ -n "$binary" ] && wanted[$binary]=1
done
rm -f "$build"/builds/*
if [ ${#wanted[@]} -ne 0 ]; then
  printf '%s\n' "${!wanted[@]}" | xargs -P "$par" -I{} bash -c 'build_one "$1" "$2"' _ "$build" {}
fi
for binary in "${!wanted[@]}"; do
  [ "$(cat "$build/builds/$binary" 2>/dev/null)" = ok ] || echo "build failed: $(target_of "$build" "$binary")"
done

# Runs
rm -f "$build"/results/*
printf '%s\n' "$@" | xargs -P "$par" -I{} bash -c 'run_one "$1" "$2"' _ "$build" {}

# Tally in the order given
passed=0; failed=0; xfail=0
for t in "$@"; do
  log="$build/logs/$t.log"
  result=$(cat "$build/results/$t" 2>/dev/null)
  if [ "$result" = pass ]; then
    echo "PASS  $t"; passed=$((passed + 1))
  elif [ "$result" != unbuilt ] && echo "$known" | grep -qx "$t"; then
    echo "XFAIL $t (listed in dv/known_failing.txt)"; xfail=$((xfail + 1))
  else
    echo "FAIL  $t (see $log)"; tail -n 20 "$log" 2>/dev/null | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done
echo "known failing: $xfail"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
