#!/usr/bin/env bash
# Runs every SymbiYosys proof in this folder side by side and fails unless all pass.
set -u
cd "$(dirname "$0")"
out=${BUILD:-../../build}/formal
mkdir -p "$out"

run_one() {
  local name=$1 out=$2 start end
  start=$(date +%s)
  sby -f --prefix "$out/$name" "$name.sby" >"$out/$name.log" 2>&1
  end=$(date +%s)
  echo $((end - start)) >"$out/$name.seconds"
}
export -f run_one

proofs=$(ls ./*.sby | xargs -n 1 basename | sed 's/\.sby$//')
printf '%s\n' $proofs | xargs -P "${FORMAL_JOBS:-4}" -I{} bash -c 'run_one "$1" "$2"' _ {} "$out"

# Tally
failed=0
for name in $proofs; do
  # A job with tasks leaves one folder per task
  status=$(cat "$out/$name"/status "$out/$name"_*/status 2>/dev/null | awk '{print $1}' | sort -u | tr '\n' ' ')
  status=${status% }
  seconds=$(cat "$out/$name.seconds" 2>/dev/null)
  if [ "$status" = PASS ]; then
    echo "PASS  $name (${seconds} s)"
  else
    echo "FAIL  $name: ${status:-no status} (see $out/$name.log)"
    grep -E 'failed assertion|ERROR' "$out/$name.log" | head -n 5 | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done
[ "$failed" -eq 0 ]
