# Flat gate-level netlist of a unit for Verilator
yosys -import

# Standard cells
# By default (GLS_CELLS=liberty) each cell is built from its Liberty function.
# With GLS_CELLS=kit the cells stay instances of the kit's UDP models, which
# Verilator 5.052 gets wrong as they stand. It turns the edge rows of a
# sequential UDP into blocking assignments, so a flop can hand its new value
# to the next flop on the same clock edge, and gls.sh compiles a copy of the
# sequential models with a 1 ps delay on every flop output. That run takes
# hundreds of times longer, so the Liberty functions stay the default. The RAM
# macros are instances of the models in syn/models either way.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list $lib_dir/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib]
foreach group {AO INVBUF OA SIMPLE} {
    lappend libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib.gz]
}
foreach lib $libs {
    if {$::env(GLS_CELLS) eq "kit"} {
        read_liberty -lib $lib
    } else {
        read_liberty -ignore_miss_func $lib
    }
}
foreach model [glob $::env(GLS_MODELS)/*.v] {
    read_verilog -lib $model
}

read_verilog $::env(GLS_NETLIST)
hierarchy -check -top $::env(GLS_TOP)
flatten
write_verilog -noattr $::env(GLS_OUT)
