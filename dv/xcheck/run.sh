#!/usr/bin/env bash
# X-start check of emp_top under Icarus Verilog, with the RAM macro models.
set -euo pipefail
cd "$(dirname "$0")/../.."
out=${BUILD:-build}/xcheck
mkdir -p "$out"

for tool in iverilog vvp yosys gcc; do
  command -v "$tool" >/dev/null || { echo "xcheck: $tool not found"; exit 1; }
done

rtl=$(grep -v '^+' rtl/emp_top.f | tr '\n' ' ')
models=$(echo syn/models/*.v)

# Stimulus and expected memory from the reference model
gcc -O2 -std=c11 -ffp-contract=off -fno-fast-math -Wall -Isw -o "$out/xcheck_job" \
  dv/xcheck/xcheck_job.c dv/model/emp_model.c
"$out/xcheck_job" "$out"

# Every flop with an asynchronous reset, by hierarchical name. The built-in
# Verilog frontend splits a reset array into registers named as Icarus names
# its words, and opt_clean gives each flop output a public name.
rm -f "$out/reset_flops.txt"
# One Yosys thread, because the threaded opt_clean of the flattened top is not
# repeatable (see make elab).
TMPDIR=/tmp YOSYS_MAX_THREADS=1 yosys -q -l "$out/yosys.log" -p "
  read_verilog -DEMP_ASAP7_MACROS -Irtl/include $rtl $models
  hierarchy -check -top emp_top
  proc
  flatten
  opt_clean
  select t:\$adff t:\$aldff %u
  tee -q -o $out/reset_flops.txt select -list % %x:+[Q] % %d
  select -clear
  tee -q -o $out/unreset_stat.txt stat -width t:\$dff a:src=rtl/* %i" >"$out/yosys.out" 2>&1 ||
  { tail -n 20 "$out/yosys.out"; exit 1; }

# A flop kept apart by a keep attribute is listed under its frontend name. A
# lookahead copy stands for its register, and a bit-select position copy for
# the index register, which the list holds already.
sed -e 's|^emp_top/\$flatten\\\(.*\)\.\$lookahead\\\([A-Za-z0-9_]*\)\$[0-9]*$|emp_top/\1.\2|' \
  -e '/\$bitselwrite\$pos\$/d' "$out/reset_flops.txt" | sort -u >"$out/reset_flops.list"
count=$(grep -c '^emp_top/' "$out/reset_flops.list" || true)
[ "$count" -gt 0 ] || { echo "xcheck: no reset flops found"; exit 1; }
if grep -v '^emp_top/[A-Za-z_][][A-Za-z0-9_.]*$' "$out/reset_flops.list"; then
  echo "xcheck: unexpected name in the reset flop list"; exit 1
fi
sed 's|^emp_top/\(.*\)$|            check_flop("\1", ^dut.\1);|' "$out/reset_flops.list" >"$out/reset_flops.vh"
echo "xcheck: $count reset flops"

# Flop bits of rtl/ without any reset, for comparison with the list in the
# design document. RAM arrays are not counted. Information only.
unreset=$(awk '$2 ~ /^\$dff_[0-9]+$/ { sub(/^\$dff_/, "", $2); bits += $1 * $2 } END { print bits + 0 }' \
  "$out/unreset_stat.txt")
echo "xcheck: $unreset flop bits without reset"

iverilog -g2005 -DEMP_ASAP7_MACROS -Irtl/include -I"$out" -s tb_xcheck -o "$out/tb_xcheck.vvp" \
  $rtl $models dv/xcheck/tb_xcheck.v

# The testbench has its own watchdog. The time-out only catches a simulator
# stuck inside one time step.
status=0
(cd "$out" && timeout 300 vvp -n tb_xcheck.vvp) >"$out/run.log" 2>&1 || status=$?
cat "$out/run.log"
if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED' "$out/run.log"; then
  echo "xcheck: FAILED (vvp exit status $status)"
  exit 1
fi
