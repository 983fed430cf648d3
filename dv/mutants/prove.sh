#!/usr/bin/env bash
# Proves the surviving mutants equivalent to the original RTL
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
out=$(realpath -m "${BUILD:-build}")/proofs
table=dv/mutants/table.tsv
mkdir -p "$out"

# Each folder under proofs/ is named after its mutant. Its proof.sby reads the
# original unit and gate.v, the unit with the mutant applied. A proof.sby in
# prove mode is a proof on its own. Next to a proof.ys, which proves the
# induction step with equiv_induct or equiv_simple, the proof.sby is the base
# case in bmc mode and must be as deep as the step. A bmc proof.sby alone is
# bounded and counts only with a waiver. A proof.ys may also hold a lemma that
# the proof.sby relies on. A file named limit in the folder raises the time
# limit of that proof, in seconds. Arguments pick proofs by id.
failed=0
begin=$(date +%s)
for dir in dv/mutants/proofs/M*/; do
  id=$(basename "$dir")
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  row=$(grep "^$id"$'\t' "$table") || { echo "FAIL     $id (not in table)"; failed=$((failed + 1)); continue; }
  IFS=$'\t' read -r _ file line _ _ old new <<<"$row"
  work=$out/$id
  limit=${PROOF_TIMEOUT:-$(cat "$dir/limit" 2>/dev/null || echo 120)}
  rm -rf "$work"; mkdir -p "$work"
  ln -s "$root/rtl" "$work/rtl"
  ln -s "$root/syn" "$work/syn"
  cp "$dir"/* dv/mutants/proofs/*.sv dv/mutants/proofs/*.v "$work"/

  # Mutated copy of the unit's file
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    echo "FAIL     $id (line $line of $file has changed)"; failed=$((failed + 1)); continue
  fi
  python3 - "$file" "$line" "$new" "$work/gate.v" <<'PY'
import sys
path, line, new, dest = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split('\n')
text[line - 1] = new
open(dest, 'w').write('\n'.join(text))
PY

  # Step first, then the base case, both within the one time limit
  start=$(date +%s)
  mode=$(awk '$1 == "mode" {print $2}' "$work/proof.sby")
  depth=$(awk '$1 == "depth" {print $2}' "$work/proof.sby")
  kind=bounded
  [ "$mode" = prove ] && kind=unbounded
  status=PASS
  if [ -f "$work/proof.ys" ]; then
    kind=unbounded
    (cd "$work" && timeout "$limit" yosys -q -l yosys.log proof.ys >/dev/null 2>&1) || status="step failed"
  fi
  if [ "$status" = PASS ]; then
    left=$((limit - $(date +%s) + start))
    (cd "$work" && timeout "$((left > 0 ? left : 1))" sby -f proof.sby >sby.log 2>&1)
    status=$(awk '{print $1}' "$work/proof/status" 2>/dev/null)
  fi
  took=$(($(date +%s) - start))
  if [ "$status" = PASS ] && [ "$kind" = unbounded ]; then
    echo "PROVED   $id (${took}s)"
  elif [ "$status" = PASS ] && grep -q "^$id"$'\t' dv/mutants/waivers.tsv 2>/dev/null; then
    echo "BOUNDED  $id (depth $depth, waived, ${took}s)"
  else
    echo "FAIL     $id (${status:-timeout or error}, $kind, ${took}s, see $work)"
    failed=$((failed + 1))
  fi
done
echo "proofs: $failed failed, $(($(date +%s) - begin))s"
[ "$failed" -eq 0 ]
