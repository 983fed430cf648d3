#!/usr/bin/env bash
# Applies each mutant in table.tsv (or only the ids given) to a copy of the
# tree and runs its test.
# A mutant is killed when its test fails, the cycle watchdog included. A
# mutant that does not build, runs past the wall-clock limit, or whose line no
# longer matches, is an error.
# A survivor passes only if prove.sh proves it equivalent (equivalent.tsv) or
# it is one of at most two waivers with a reason (waivers.tsv).
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
out=${BUILD:-build}/mutants
mkdir -p "$out"
table=dv/mutants/table.tsv
[ -f "$table" ] || { echo "no mutant table"; exit 1; }
jobs=${MUTANT_JOBS:-$(nproc)}

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local dir="$out/$id"
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl dv syn sw Makefile "$dir"/
  local current
  current=$(sed -n "${line}p" "$dir/$file")
  if [ "$current" != "$old" ]; then
    echo "$id GONE"; return
  fi
  python3 - "$dir/$file" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
text = open(path).read().split('\n')
text[line - 1] = new
open(path, 'w').write('\n'.join(text))
PY

  # Unit tests have a binary each, top-level tests share the top binary, and
  # make xcheck builds and runs in one step
  local target
  case $test in
    unit-*) target=build/unit/${test#unit-}/Vtb ;;
    top-*) target=build/top/Vtb_top ;;
    xcheck) target= ;;
    *) echo "$id NOBUILD"; return ;;
  esac
  local start=$SECONDS
  mkdir -p "$dir/build/unit"
  if [ -n "$target" ] && ! (cd "$dir" && make -s BUILD=build "$target" JOBS=1 >build.log 2>&1); then
    times >"$dir/times.txt"
    rm -rf "$dir/build"
    echo "$id NOBUILD $((SECONDS - start)) $(cpu_seconds "$dir/times.txt")"; return
  fi
  if [ -n "$target" ]; then
    (cd "$dir" && timeout 600 make -s BUILD=build RUN_ONLY=1 "run-$test" >run.log 2>&1)
  else
    (cd "$dir" && timeout 600 make -s BUILD=build xcheck >run.log 2>&1)
  fi
  local status=$?
  times >"$dir/times.txt"
  local took="$((SECONDS - start)) $(cpu_seconds "$dir/times.txt")"
  # The row's simulator build is a few hundred MB and a hundred rows do not
  # fit on every disk; its logs and mutated tree stay for a look afterwards
  rm -rf "$dir/build"
  if [ "$status" -eq 124 ]; then
    echo "$id TIMEOUT $took"
  elif [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log"; then
    echo "$id SURVIVED $took"
  elif [ -z "$target" ] && ! grep -q '^xcheck: FAILED' "$dir/run.log"; then
    # A build or tool error of make xcheck is no kill
    echo "$id NOBUILD $took"
  else
    echo "$id KILLED $took"
  fi
}

# User and system seconds of the row's finished children, from the output of
# the times builtin. It runs in run_one itself, because a command
# substitution is a subshell of its own and sees no children.
cpu_seconds() {
  tail -n 1 "$1" | awk '{
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d", total }'
}
export -f run_one cpu_seconds
export out

only=" $* "
grep '^M[0-9]' "$table" | while IFS=$'\t' read -r id file line class test old new; do
  [ "$only" = "  " ] || [[ "$only" == *" $id "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort >"$out/results.txt"

killed=0; bad=0
while read -r id verdict took cpu; do
  case $verdict in
    KILLED) killed=$((killed + 1)); echo "KILLED   $id (${took}s, ${cpu}s CPU)" ;;
    SURVIVED)
      if grep -q "^$id"$'\t' dv/mutants/equivalent.tsv 2>/dev/null; then
        echo "EQUIV    $id (proved by prove.sh: $(grep "^$id"$'\t' dv/mutants/equivalent.tsv | cut -f2))"
      elif grep -q "^$id"$'\t' dv/mutants/waivers.tsv 2>/dev/null; then
        echo "WAIVED   $id ($(grep "^$id"$'\t' dv/mutants/waivers.tsv | cut -f2))"
      else
        echo "SURVIVED $id"; bad=$((bad + 1))
      fi ;;
    *) echo "ERROR    $id $verdict"; bad=$((bad + 1)) ;;
  esac
done <"$out/results.txt"
total=$(wc -l <"$out/results.txt")
waived=$(grep -c . dv/mutants/waivers.tsv 2>/dev/null || true)
if [ "${waived:-0}" -gt 2 ]; then
  echo "more than two waivers"; bad=$((bad + 1))
fi
echo "mutants: $total run, $killed killed, $bad not killed or broken"
[ "$total" -gt 0 ] && [ "$bad" -eq 0 ]
