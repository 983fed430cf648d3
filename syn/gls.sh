#!/usr/bin/env bash
# Gate-level run of a unit's routed netlist under the unit's own testbench
set -euo pipefail
cd "$(dirname "$0")/.."

top=${1:?usage: syn/gls.sh UNIT, for example emp_wr}
unit=${top#emp_}
build=${BUILD:-build}
out=$build/gls/$top
netlist=${GLS_NETLIST:-${PNR_DIR:-$build/pnr}/results/asap7/$top/base/6_final.v}
bench=dv/unit/$unit
cells=${GLS_CELLS:-liberty}

for tool in yosys verilator; do
    command -v $tool >/dev/null || { echo "gls: $tool not found"; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] || { echo "gls: FLOW_HOME is not set"; exit 1; }
[ -f "$netlist" ] || { echo "gls: no routed netlist $netlist, run make pnr PNR_TOP=$top first"; exit 1; }
[ -f "$bench/files.f" ] || { echo "gls: no unit testbench in $bench"; exit 1; }
case $cells in
    liberty|kit) ;;
    *) echo "gls: GLS_CELLS is liberty or kit, not $cells"; exit 1 ;;
esac
rm -rf "$out"
mkdir -p "$out/bench"

# Flat netlist
GLS_CELLS=$cells GLS_MODELS=syn/models GLS_NETLIST=$netlist GLS_TOP=$top GLS_OUT=$out/netlist.v \
    TMPDIR=/tmp yosys -q -l "$out/yosys.log" -c syn/gls_netlist.tcl

# Kit cell models
# Verilator 5.052 turns the edge rows of a sequential UDP into blocking
# assignments, so a flop's new value can reach another flop on the same edge.
# We compile a copy of the sequential models with a 1 ps delay on every flop
# and latch output, and check it on a two-flop chain first. The clock gates
# are left alone, because a delay there would skew the clock.
cell_models=()
build_options=()
if [ "$cells" = kit ]; then
    kit=$FLOW_HOME/platforms/asap7/verilog/stdcell
    seq=$out/asap7sc7p5t_SEQ_delayed.v
    sed -E -e 's|^`timescale 1ns/10ps|`timescale 1ps/1ps|' \
        -e 's/^([[:space:]]*)buf \((Q|QN), /\1buf #1 (\2, /' \
        "$kit"/asap7sc7p5t_SEQ_RVT_TT_*.v >"$seq"
    registers=$(grep -c '^module' "$seq")
    clock_gates=$(grep -c '^module ICG' "$seq")
    delayed=$(grep -c '^[[:space:]]*buf #1 (Q' "$seq")
    [ "$delayed" -eq $((registers - clock_gates)) ] ||
        { echo "gls: $delayed of $((registers - clock_gates)) kit flop and latch outputs delayed"; exit 1; }
    for group in AO INVBUF OA SIMPLE; do
        cell_models+=("$kit"/asap7sc7p5t_${group}_RVT_TT_*.v)
    done
    cell_models+=("$seq" "$kit/empty.v")

    # One compiler run per generated file, because Verilator's default
    # grouping of them needed more than 6 GB for emp_wr
    build_options+=(--output-groups 0)

    verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-SPECIFYIGN \
        syn/gls_flop_chain.v "$seq" "$kit"/asap7sc7p5t_INVBUF_RVT_TT_*.v \
        --top-module gls_flop_chain -Mdir "$out/chain" -o Vchain >"$out/chain.log" 2>&1 &&
        "$out/chain/Vchain" >>"$out/chain.log" 2>&1 || true
    grep -q '^flop chain passed' "$out/chain.log" ||
        { echo "gls: the kit flop chain fails in Verilator, see $out/chain.log"; exit 1; }
fi

# Testbench sources
# The RTL files and the bound checkers of the file list are left out,
# because the checkers look at RTL internals that the netlist no longer has.
# For the same reason a read of the DUT's internals in the testbench becomes
# a zero, so the check or message that holds it does nothing at gate level.
# Every such line is listed in the log.
sources=()
while read -r entry; do
    case $entry in
        ''|'#'*) ;;
        +incdir+*) sources+=("$entry") ;;
        rtl/*) ;;
        dv/checkers/*) echo "gls: checker left out: $entry" ;;
        *)
            copy=$out/bench/$(basename "$entry")
            sed -E "s/\bdut\.[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*/'0/g" "$entry" >"$copy"
            diff "$entry" "$copy" | sed -n 's/^< */gls: internal read left out: /p' || true
            sources+=("$copy")
            ;;
    esac
done <"$bench/files.f"
[ ${#sources[@]} -gt 1 ] || { echo "gls: no testbench file in $bench/files.f"; exit 1; }

# Build and run
verilator --binary --timing --assert -j "${JOBS:-2}" "${build_options[@]}" -Wno-fatal -Wno-lint -Wno-style \
    -Wno-TIMESCALEMOD -Wno-SPECIFYIGN -Irtl/include --x-assign unique --x-initial unique \
    -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
    "${sources[@]}" "$out/netlist.v" syn/models/*.v "${cell_models[@]}" \
    --top-module "tb_$unit" -Mdir "$out/obj" -o Vtb >"$out/build.log" 2>&1 ||
    { tail -n 40 "$out/build.log"; exit 1; }

# Gate-level and RTL runs on the same seed
# Both must pass, and their printed lines must agree apart from Verilator's
# own summary lines, which start with "- ".
seed=${SEED:-1}
args=(+verilator+rand+reset+2 +verilator+seed+$seed +SEED=$seed)
if [ -f "$bench/run.args" ]; then
    read -r -a extra <"$bench/run.args"
    args+=("${extra[@]}")
fi
(cd "$out" && ./obj/Vtb "${args[@]}") >"$out/run.log" 2>&1 || true
mkdir -p "$build/unit"
make --no-print-directory BUILD="$build" JOBS="${JOBS:-2}" "$build/unit/$unit/Vtb" >"$out/rtl_build.log" 2>&1 ||
    { tail -n 20 "$out/rtl_build.log"; echo "gls: RTL build of $unit failed"; exit 1; }
(cd "$build/unit/$unit" && ./Vtb "${args[@]}") >"$out/rtl.log" 2>&1 || true

tail -n 5 "$out/run.log"
status=0
grep -q '^TEST PASSED' "$out/run.log" || { echo "gls: $top failed at gate level, see $out/run.log"; status=1; }
grep -q '^TEST PASSED' "$out/rtl.log" || { echo "gls: the RTL run of $unit failed, see $out/rtl.log"; status=1; }
if ! diff <(grep -v '^- ' "$out/rtl.log") <(grep -v '^- ' "$out/run.log") >"$out/compare.diff"; then
    echo "gls: gate-level and RTL output differ, see $out/compare.diff"
    status=1
fi
[ $status -eq 0 ] && echo "gls: $top passed at gate level on $cells cells and matches RTL (seed $seed)"
exit $status
