# Setup timing of the whole emp_top at the WC corner over the unit netlists (OpenSTA)
foreach lib $::env(LIB_FILES) {
    read_liberty $lib
}
foreach netlist $::env(STA_NETLISTS) {
    read_verilog $netlist
}
link_design emp_top
read_sdc $::env(STA_SDC)

# The reset tree is one unbuffered net until placement, and this OpenSTA
# accepts set_ideal_network but ignores it, so the net cannot be made ideal.
# We time data pins only. A unit's layout report times recovery and removal
# from its rst_n port, and the top's reset tree from u_rst_sync to the units
# is timed in no run.
set sta_recovery_removal_checks_enabled 0

set report [open $::env(STA_REPORT) w]

# Unclocked flops, loops through the units and unconstrained endpoints
if {[check_setup -verbose -no_clock -loops -unconstrained_endpoints]} {
    puts $report "check clean"
} else {
    puts $report "check problems"
}

# Unit of each top-level instance
set unit_of {}
foreach cell [get_cells *] {
    if {[get_property $cell is_hierarchical]} {
        dict set unit_of [get_name $cell] [get_property $cell ref_name]
    }
}
foreach unit $::env(STA_UNITS) {
    if {[lsearch -exact [dict values $unit_of] $unit] < 0} {
        error "unit $unit has no instance in emp_top"
    }
}

# A pin names its unit by the first instance of its path. Top ports and the
# top's own cells (the reset synchronizer) belong to emp_top.
proc pin_unit {name} {
    global unit_of
    set slash [string first "/" $name]
    if {$slash < 0} {
        return emp_top
    }
    set instance [string range $name 0 [expr {$slash - 1}]]
    if {[dict exists $unit_of $instance]} {
        return [dict get $unit_of $instance]
    }
    return emp_top
}

# Units a path passes through, in order
proc path_route {path} {
    set route {}
    foreach point [get_property $path points] {
        set unit [pin_unit [get_full_name [get_property $point pin]]]
        if {$unit ne [lindex $route end]} {
            lappend route $unit
        }
    }
    return [join $route ">"]
}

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

proc path_line {tag path} {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    return [format "%s %.1f %d %s %s %s %s %s" $tag [get_property $path slack] \
        [path_levels $path] [pin_unit $start] $start [pin_unit $end] $end \
        [path_route $path]]
}

# Cells, macros and flops by unit
set counts {}
foreach unit [concat emp_top $::env(STA_UNITS)] {
    dict set counts $unit {0 0 0}
}
foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
        continue
    }
    set unit [pin_unit [get_full_name $cell]]
    set entry [dict get $counts $unit]
    if {[string match "fake*" [get_property $cell ref_name]]} {
        lset entry 1 [expr {[lindex $entry 1] + 1}]
    } else {
        lset entry 0 [expr {[lindex $entry 0] + 1}]
    }
    dict set counts $unit $entry
}
foreach cell [all_registers -cells] {
    if {![string match "fake*" [get_property $cell ref_name]]} {
        set unit [pin_unit [get_full_name $cell]]
        set entry [dict get $counts $unit]
        lset entry 2 [expr {[lindex $entry 2] + 1}]
        dict set counts $unit $entry
    }
}
set totals {0 0 0}
dict for {unit entry} $counts {
    puts $report "unit $unit [join $entry { }]"
    foreach index {0 1 2} {
        lset totals $index [expr {[lindex $totals $index] + [lindex $entry $index]}]
    }
}
puts $report "cells [lindex $totals 0]"
puts $report "macros [lindex $totals 1]"
puts $report "flops [lindex $totals 2]"

# Slack
puts $report [format "wns %.1f" [worst_slack -max]]
puts $report [format "tns %.1f" [total_negative_slack -max]]

# Ten worst endpoints
set worst [find_timing_paths -path_delay max -sort_by_slack \
    -group_path_count 10 -endpoint_path_count 1]
foreach path [lrange $worst 0 9] {
    puts $report [path_line path $path]
}

# Failing endpoints, worst path of each, grouped by the units it passes
set failing [find_timing_paths -path_delay max -sort_by_slack -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
set routes {}
foreach path $failing {
    set route [path_route $path]
    if {[dict exists $routes $route]} {
        dict set routes $route count [expr {[dict get $routes $route count] + 1}]
    } else {
        dict set routes $route [dict create count 1 path $path]
    }
}
puts $report "failing [llength $failing]"
dict for {route entry} $routes {
    puts $report [path_line "route [dict get $entry count]" [dict get $entry path]]
}

# Worst internal path of every unit
set clock_pins {}
set data_pins {}
foreach pin [all_registers -clock_pins] {
    dict lappend clock_pins [pin_unit [get_full_name $pin]] $pin
}
foreach pin [all_registers -data_pins] {
    dict lappend data_pins [pin_unit [get_full_name $pin]] $pin
}
foreach unit $::env(STA_UNITS) {
    if {![dict exists $clock_pins $unit] || ![dict exists $data_pins $unit]} {
        continue
    }
    set paths [find_timing_paths -path_delay max \
        -from [dict get $clock_pins $unit] -to [dict get $data_pins $unit]]
    if {[llength $paths] > 0} {
        puts $report [path_line "internal $unit" [lindex $paths 0]]
    }
}
# Worst path from every unit into another unit or to a top port, and from
# the top's inputs, so the paths between units show even where they pass
foreach unit $::env(STA_UNITS) {
    if {![dict exists $clock_pins $unit]} {
        continue
    }
    set outside [all_outputs]
    dict for {other pins} $data_pins {
        if {$other ne $unit} {
            set outside [concat $outside $pins]
        }
    }
    set paths [find_timing_paths -path_delay max \
        -from [dict get $clock_pins $unit] -to $outside]
    if {[llength $paths] == 0} {
        error "no path leaves unit $unit"
    }
    puts $report [path_line "cross $unit" [lindex $paths 0]]
}
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set paths [find_timing_paths -path_delay max -from $inputs]
if {[llength $paths] == 0} {
    error "no path starts at an input"
}
puts $report [path_line "cross inputs" [lindex $paths 0]]

# Handshakes between units that were left untimed by the unit runs
set watched {axi_arready u_rdq/rdq_ctl_ready u_rdq/rdq_burst_ready u_deq/deq_line_ready
    u_sched/sched_row_pop* u_cache/cache_lookup_ready apb_pslverr apb_pready}
foreach name $watched {
    if {[string first "/" $name] >= 0} {
        set points [get_pins $name]
        set where -through
    } elseif {[get_property [get_ports $name] direction] == "input"} {
        set points [get_ports $name]
        set where -from
    } else {
        set points [get_ports $name]
        set where -to
    }
    if {[llength $points] == 0} {
        error "no pin or port $name"
    }
    set paths [find_timing_paths -path_delay max $where $points]
    if {[llength $paths] == 0} {
        error "no path through $name"
    }
    puts $report [path_line "through $name" [lindex $paths 0]]
}

puts $report "end"
close $report

# Worst path in full
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1
