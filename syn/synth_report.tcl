# Size and setup timing of the synthesized netlist at the WC corner (OpenSTA)
foreach lib $::env(LIB_FILES) {
    read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

# The reset tree is one unbuffered net until placement, and this OpenSTA
# accepts set_ideal_network but ignores it, so the net cannot be made ideal.
# We time data pins only. The layout report times recovery and removal.
set sta_recovery_removal_checks_enabled 0

# Logic levels of a path, counted as cell outputs after the startpoint
proc path_levels {path} {
    set levels 0
    foreach point [lrange [get_property $path points] 1 end] {
        if {[get_property [get_property $point pin] direction] == "output"} {
            incr levels
        }
    }
    return $levels
}

# Cells and area
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
# A hierarchical netlist (SYNTH_HIERARCHICAL=1) keeps module instances, which
# have no library cell, so we count leaf cells only.
foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
        continue
    }
    set lib_cell [get_lib_cells -of_objects $cell]
    set area [get_property $lib_cell area]
    if {[string match "fake*" [get_name $lib_cell]]} {
        incr macros
        set macro_area [expr {$macro_area + $area}]
    } else {
        incr cells
        set cell_area [expr {$cell_area + $area}]
    }
}
puts [format "design            %s" $::env(DESIGN_NAME)]
puts [format "standard cells    %d" $cells]
puts [format "cell area         %.1f um2" $cell_area]
puts [format "RAM macros        %d" $macros]
puts [format "macro area        %.1f um2" $macro_area]

set flops 0
foreach cell [all_registers -cells] {
    if {![string match "fake*" [get_name [get_lib_cells -of_objects $cell]]]} {
        incr flops
    }
}
puts [format "flops             %d" $flops]
report_worst_slack -max -digits 1
report_tns -max -digits 1

set worst [lindex [find_timing_paths -path_delay max] 0]
puts [format "worst path        %.1f ps, %d levels" \
    [get_property $worst slack] [path_levels $worst]]
puts "      from [get_full_name [get_property $worst startpoint]]"
puts "      to   [get_full_name [get_property $worst endpoint]]"

# Worst register-to-register path
# Ports carry the 750 ps budget of the constraints, so a small top can show
# its worst path at a port while its own logic has more slack.
set internal [find_timing_paths -path_delay max \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if {[llength $internal] > 0} {
    set path [lindex $internal 0]
    puts [format "worst internal    %.1f ps, %d levels" \
        [get_property $path slack] [path_levels $path]]
    puts "      from [get_full_name [get_property $path startpoint]]"
    puts "      to   [get_full_name [get_property $path endpoint]]"
}

# Failing endpoints by unit
# The unit is the first instance name below the top, the top itself for its
# own flops, or "ports". Flat netlists join instance names with "." and
# hierarchical ones with "/".
set failing [find_timing_paths -path_delay max -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
set units {}
foreach path $failing {
    set endpoint [get_full_name [get_property $path endpoint]]
    set startpoint [get_full_name [get_property $path startpoint]]
    set slack [get_property $path slack]
    set instance [file dirname [string trimleft $endpoint "\\"]]
    if {[string first "/" $endpoint] < 0} {
        set unit ports
    } elseif {[regexp {[./]} $instance] == 0} {
        set unit $::env(DESIGN_NAME)
    } else {
        set unit [lindex [split $instance "./"] 0]
    }
    if {![dict exists $units $unit]} {
        dict set units $unit [list 0 $slack $startpoint $endpoint]
    }
    set entry [dict get $units $unit]
    lset entry 0 [expr {[lindex $entry 0] + 1}]
    if {$slack < [lindex $entry 1]} {
        set entry [list [lindex $entry 0] $slack $startpoint $endpoint]
    }
    dict set units $unit $entry
}
puts [format "failing endpoints %d" [llength $failing]]
dict for {unit entry} $units {
    lassign $entry count slack startpoint endpoint
    puts [format "  %-12s %6d endpoints, worst %.1f ps" $unit $count $slack]
    puts "      from $startpoint"
    puts "      to   $endpoint"
}

# Worst path
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1
