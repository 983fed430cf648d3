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

for tool in yosys verilator; do
    command -v $tool >/dev/null || { echo "gls: $tool not found"; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] || { echo "gls: FLOW_HOME is not set"; exit 1; }
[ -f "$netlist" ] || { echo "gls: no routed netlist $netlist, run make pnr PNR_TOP=$top first"; exit 1; }
[ -f "$bench/files.f" ] || { echo "gls: no unit testbench in $bench"; exit 1; }
rm -rf "$out"
mkdir -p "$out/bench"

# Flat netlist
GLS_MODELS=syn/models GLS_NETLIST=$netlist GLS_TOP=$top GLS_OUT=$out/netlist.v \
    TMPDIR=/tmp yosys -q -l "$out/yosys.log" -c syn/gls_netlist.tcl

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
verilator --binary --timing --assert -j "${JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
    -Wno-TIMESCALEMOD -Irtl/include --x-assign unique --x-initial unique \
    -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
    "${sources[@]}" "$out/netlist.v" syn/models/*.v \
    --top-module "tb_$unit" -Mdir "$out/obj" -o Vtb >"$out/build.log" 2>&1 ||
    { tail -n 40 "$out/build.log"; exit 1; }

seed=${SEED:-1}
(cd "$out" && ./obj/Vtb +verilator+rand+reset+2 +verilator+seed+$seed +SEED=$seed) >"$out/run.log" 2>&1 || true
tail -n 5 "$out/run.log"
if grep -q '^TEST PASSED' "$out/run.log"; then
    echo "gls: $top passed at gate level (seed $seed)"
else
    echo "gls: $top failed at gate level, see $out/run.log"
    exit 1
fi
