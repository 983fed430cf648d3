#!/usr/bin/env bash
# X-start check of emp_top under Icarus Verilog, with the RAM macro models.
# Given netlist files, it runs the synthesized emp_top instead of the RTL.
set -euo pipefail
cd "$(dirname "$0")/../.."
netlists=("$@")
if [ ${#netlists[@]} -gt 0 ]; then
  out=${BUILD:-build}/xcheck-gl
  tools="iverilog vvp gcc python3 prlimit /usr/bin/time"
else
  out=${BUILD:-build}/xcheck
  tools="iverilog vvp gcc yosys"
fi
mkdir -p "$out"
rm -f "$out/run.time"

for tool in $tools; do
  command -v "$tool" >/dev/null || { echo "xcheck: $tool not found"; exit 1; }
done

models=$(echo syn/models/*.v)

# Stimulus and expected memory from the reference model
gcc -O2 -std=c11 -ffp-contract=off -fno-fast-math -Wall -Isw -o "$out/xcheck_job" \
  dv/xcheck/xcheck_job.c dv/model/emp_model.c -lm
"$out/xcheck_job" "$out"

if [ ${#netlists[@]} -eq 0 ]; then
  rtl=$(grep -v '^+' rtl/emp_top.f | tr '\n' ' ')

  # Registers and arrays of rtl/ without reset, by module, before flattening,
  # then every flop with an asynchronous reset, by hierarchical name. The
  # built-in Verilog frontend splits a reset array into registers named as
  # Icarus names its words. opt_clean gives each flop output a public name and
  # drops the flops that proc makes for loop variables and for function and
  # memory write temporaries. proc runs with -norom, because a case table turned
  # into a ROM would be listed as an array. Yosys runs on one thread, because
  # the threaded opt_clean of the flattened top is not repeatable (see make
  # elab).
  rm -f "$out/reset_flops.txt" "$out/unreset_regs.txt" "$out/unreset_arrays.txt"
  TMPDIR=/tmp YOSYS_MAX_THREADS=1 yosys -q -l "$out/yosys.log" -p "
    read_verilog -DEMP_ASAP7_MACROS -Irtl/include $rtl $models
    hierarchy -check -top emp_top
    proc -norom
    opt_clean
    select -assert-none t:\$*ff* t:\$paramod* t:\$dff t:\$adff t:\$aldff %u %u %u %d
    select t:\$dff a:src=rtl/* %i
    tee -q -o $out/unreset_regs.txt select -list % %x:+[Q] % %d
    select -clear
    tee -q -o $out/unreset_arrays.txt select -list m:* a:src=rtl/* %i
    flatten
    opt_clean
    select t:\$adff t:\$aldff %u
    tee -q -o $out/reset_flops.txt select -list % %x:+[Q] % %d
    select -clear" >"$out/yosys.out" 2>&1 ||
    { tail -n 20 "$out/yosys.out"; exit 1; }

  # Registers without reset against the list of those meant to have none, by
  # module and register name without indices
  sed -E -e 's/^\$paramod\$[0-9a-f]+\\//' -e 's/^\$paramod\\([A-Za-z_][A-Za-z0-9_]*)\\[^/]*\//\1\//' \
    -e 's/\[[0-9]+\]//g' "$out/unreset_regs.txt" "$out/unreset_arrays.txt" | LC_ALL=C sort -u >"$out/unreset.found"
  name='[A-Za-z_][A-Za-z0-9_]*'
  if grep -v -E "^$name/$name(\.$name)*\$" "$out/unreset.found"; then
    echo "xcheck: unexpected name in the list of registers without reset"; exit 1
  fi
  grep -q . "$out/unreset.found" || { echo "xcheck: no registers without reset found"; exit 1; }
  tr '/' ' ' <"$out/unreset.found" | LC_ALL=C sort >"$out/unreset.found.pairs"
  awk -v name="^$name(\\\\.$name)*\$" '
    /^#/ || /^[ \t]*$/ { next }
    /^\[[a-z]+\] [^ ]/ { group = 1; next }
    {
      if (!group || NF < 2 || $1 !~ name) { bad = 1; print "xcheck: bad line " NR " of the unreset list" >"/dev/stderr"; next }
      for (i = 2; i <= NF; i++) {
        if ($i !~ name) { bad = 1; print "xcheck: bad name " $i " in the unreset list" >"/dev/stderr" }
        print $1, $i
      }
    }
    END { exit bad }' dv/xcheck/unreset.txt | LC_ALL=C sort >"$out/unreset.listed" || exit 1
  if uniq -d "$out/unreset.listed" | grep .; then
    echo "xcheck: listed twice in the unreset list"; exit 1
  fi
  unlisted=$(LC_ALL=C comm -23 "$out/unreset.found.pairs" "$out/unreset.listed")
  stale=$(LC_ALL=C comm -13 "$out/unreset.found.pairs" "$out/unreset.listed")
  if [ -n "$unlisted" ] || [ -n "$stale" ]; then
    [ -z "$unlisted" ] || printf 'xcheck: no reset, not in dv/xcheck/unreset.txt: %s\n' $(echo "$unlisted" | tr ' ' '.')
    [ -z "$stale" ] || printf 'xcheck: in dv/xcheck/unreset.txt, but reset or gone: %s\n' $(echo "$stale" | tr ' ' '.')
    echo "xcheck: FAILED, registers without reset differ from the list"
    exit 1
  fi
  echo "xcheck: $(wc -l <"$out/unreset.listed") registers and arrays without reset, all on the list"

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

  iverilog -g2005 -DEMP_ASAP7_MACROS -Irtl/include -I"$out" -s tb_xcheck -o "$out/tb_xcheck.vvp" \
    $rtl $models dv/xcheck/tb_xcheck.v

  limit=300
  run=(vvp -n tb_xcheck.vvp)
else
  [ -n "${FLOW_HOME:-}" ] || { echo "xcheck: FLOW_HOME is not set"; exit 1; }
  for netlist in "${netlists[@]}"; do
    [ -f "$netlist" ] || { echo "xcheck: no netlist $netlist"; exit 1; }
  done
  kit=$FLOW_HOME/platforms/asap7/verilog/stdcell
  kit_models=$(ls "$kit"/asap7sc7p5t_*_RVT_*.v)
  seq_models=$(ls "$kit"/asap7sc7p5t_SEQ_RVT_*.v)

  # The kit's cells inlined, because Icarus keeps several kilobytes for each
  # module instance and 1.5 million of them do not fit
  python3 syn/gls_inline.py $(printf -- '--models %s ' $kit_models) --output "$out/netlist.v" \
    --flops "$out/flops.txt" --check "$out/cell_check.v" "${netlists[@]}"

  # The inlined cells against the kit's own models, on 0, 1 and X
  iverilog -g2005 -s gls_cells_check -o "$out/cell_check.vvp" "$out/cell_check.v" $kit_models \
    >"$out/cell_check.log" 2>&1 || { tail -n 20 "$out/cell_check.log"; exit 1; }
  (cd "$out" && vvp -n cell_check.vvp) | tee -a "$out/cell_check.log"
  grep -q '^cell check passed' "$out/cell_check.log" || { echo "xcheck: FAILED, inlined cells differ from the kit"; exit 1; }

  # Memory is capped, so that a run next to a layout fails rather than
  # pushes the layout out
  memory=${XCHECK_MEMORY:-8000000000}
  /usr/bin/time -v -o "$out/compile.time" prlimit --as="$memory" \
    iverilog -g2005 -DEMP_GATE_LEVEL -s tb_xcheck -o "$out/tb_xcheck.vvp" \
    dv/xcheck/tb_xcheck.v "$out/netlist.v" $models $seq_models >"$out/compile.log" 2>&1 ||
    { grep -v 'sorry: ifnone' "$out/compile.log" | tail -n 20; tail -n 25 "$out/compile.time"; exit 1; }
  grep -E 'Elapsed|Maximum resident' "$out/compile.time" | sed 's/^\s*/xcheck: iverilog /'

  limit=${XCHECK_TIMEOUT:-3600}
  run=(/usr/bin/time -v -o run.time prlimit --as="$memory" vvp -n tb_xcheck.vvp)
fi

# The testbench has its own watchdog. The time-out only catches a simulator
# stuck inside one time step.
status=0
(cd "$out" && timeout "$limit" "${run[@]}") >"$out/run.log" 2>&1 || status=$?
cat "$out/run.log"
if [ -f "$out/run.time" ]; then
  grep -E 'Elapsed|Maximum resident' "$out/run.time" | sed 's/^\s*/xcheck: vvp /'
fi
if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED' "$out/run.log"; then
  echo "xcheck: FAILED (vvp exit status $status)"
  exit 1
fi
