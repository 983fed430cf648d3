# Flat gate-level netlist of a routed unit for Verilator
yosys -import

# Cell functions from the Liberty files
# Yosys builds each standard cell from its Liberty function. Verilator also
# runs the kit's UDP models, which match these functions cell by cell, but
# with them the synthesized emp_rdq fails its testbench on the first AR beat
# while these pass, so we keep the Liberty functions. The RAM macros stay as
# instances of the models in syn/models.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SIMPLE} {
    read_liberty -ignore_miss_func {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib.gz]
}
read_liberty -ignore_miss_func $lib_dir/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
foreach model [glob $::env(GLS_MODELS)/*.v] {
    read_verilog -lib $model
}

read_verilog $::env(GLS_NETLIST)
hierarchy -check -top $::env(GLS_TOP)
flatten
write_verilog -noattr $::env(GLS_OUT)
