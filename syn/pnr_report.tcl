# Layout summary of one unit from the flow's final results and logs
package require json

set failures {}
proc fail {message} {
    lappend ::failures $message
    puts "pnr_report: $message"
}

proc read_text {path} {
    if {![file readable $path]} {
        fail "missing $path"
        return ""
    }
    set channel [open $path r]
    set text [read $channel]
    close $channel
    return $text
}

set design $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set logs $::env(LOG_DIR)

# Version of the RTL
if {![info exists ::env(PNR_COMMIT)] || ![regexp {^[0-9a-f]{7,40}$} $::env(PNR_COMMIT)]} {
    fail "no RTL commit, set PNR_COMMIT for a copy without git history"
    set commit unknown
} else {
    set commit $::env(PNR_COMMIT)
}

# Router violations
# The detailed router prints the count after every pass, and the last one
# is the result.
set route_log [read_text $logs/5_2_route.log]
set drc_counts [regexp -all -inline {Number of violations = ([0-9]+)} $route_log]
if {[llength $drc_counts] == 0} {
    fail "no violation count in 5_2_route.log"
    set drc_count -1
} else {
    set drc_count [lindex $drc_counts end]
}
if {![file exists $::env(REPORTS_DIR)/5_route_drc.rpt]} {
    fail "missing 5_route_drc.rpt"
}

# Area from the flow's final metrics
set metrics_text [read_text $logs/6_report.json]
set core_area -1
set utilization -1
if {$metrics_text ne ""} {
    if {[catch {json::json2dict $metrics_text} metrics]} {
        fail "6_report.json does not parse"
    } else {
        foreach {key name} {
            finish__design__core__area core_area
            finish__design__instance__utilization utilization
        } {
            if {![dict exists $metrics $key] || ![string is double -strict [dict get $metrics $key]]} {
                fail "6_report.json has no number for $key"
            } else {
                set $name [dict get $metrics $key]
            }
        }
    }
}

# Final database with extracted parasitics
foreach file [list $results/6_final.odb $results/6_final.sdc $results/6_final.spef] {
    if {![file readable $file]} {
        fail "missing $file"
    }
}
if {[llength $failures] > 0} {
    exit 1
}
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Cells and macros
# Fill, tap and decap cells are physical only, so we leave them out.
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock]} {
        incr macros
    } elseif {[$master isCore] && ![$master isFiller]
              && [$master getType] ne "CORE_WELLTAP"
              && ![string match "DECAP*" [$master getName]]} {
        incr cells
    }
}

# Routing
# A signal net with two or more pins must have a routed wire.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
        incr unrouted
    }
}

# Timing at both corners
set clock [lindex [all_clocks] 0]
set period [get_property $clock period]
set setup_wns [sta::worst_slack -max -scene WC]
set setup_tns [sta::total_negative_slack -max -scene WC]
set setup_fast [sta::worst_slack -max -scene BC]
set hold_wns [sta::worst_slack -min -scene BC]
set hold_slow [sta::worst_slack -min -scene WC]
foreach name {period setup_wns setup_tns setup_fast hold_wns hold_slow} {
    if {![string is double -strict [set $name]]} {
        fail "no number for $name: [set $name]"
    }
}

# Recovery and removal at both corners
# Every clear or preset pin that is not tied off must have both checks. The
# synchronizer's own clears in emp_top are left out, because the constraints
# false-path rst_n there.
set clears {}
foreach pin [all_registers -async_pins] {
    set name [get_full_name $pin]
    if {[sta::pin_sim_logic_value $pin] eq "X" && ![string match "u_rst_sync*" $name]} {
        lappend clears $name
    }
}
if {[llength $clears] == 0} {
    fail "no clear or preset pin to check"
}
proc async_wns {delay scene check} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $delay -scene $scene \
        -sort_by_slack -group_path_count 1000000 -endpoint_path_count 1]
    set checked {}
    foreach path $paths {
        dict set checked [get_full_name [get_property $path endpoint]] 1
    }
    set missing 0
    foreach name $::clears {
        if {![dict exists $checked $name]} {
            incr missing
        }
    }
    if {$missing > 0} {
        fail "$missing of [llength $::clears] clear and preset pins have no $check check at $scene"
    }
    if {[llength $paths] == 0} {
        return none
    }
    return [get_property [lindex $paths 0] slack]
}
set recovery_wns [async_wns max WC recovery]
set recovery_fast [async_wns max BC recovery]
set removal_wns [async_wns min BC removal]
set removal_slow [async_wns min WC removal]
if {[llength $failures] > 0} {
    exit 1
}
set met [expr {min($setup_wns, $setup_fast, $hold_wns, $hold_slow, $recovery_wns,
                   $recovery_fast, $removal_wns, $removal_slow) >= 0 ? "yes" : "no"}]
set clean [expr {$drc_count == 0 && $unrouted == 0 ? "yes" : "no"}]

set header "| Unit | Cells | RAM macros | Core area (um2) | Utilization | Setup WNS at WC (ps) | Setup TNS at WC (ps) | Hold WNS at BC (ps) | Hold WNS at WC (ps) | Recovery WNS at WC (ps) | Removal WNS at BC (ps) | Removal WNS at WC (ps) | Router DRC | Unrouted nets | Clock period (ps) | Met | Version |\n| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |"
set row [format "| %s | %d | %d | %.0f | %.1f%% | %+.1f | %.1f | %+.1f | %+.1f | %+.1f | %+.1f | %+.1f | %d | %d | %.0f | %s | %s |" \
    $design $cells $macros $core_area [expr {100.0 * $utilization}] \
    $setup_wns $setup_tns $hold_wns $hold_slow $recovery_wns $removal_wns $removal_slow \
    $drc_count $unrouted $period $met $commit]
puts ""
puts $header
puts $row

# Row and header for the table of make pnr over every unit
foreach {name text} [list PNR_ROW $row PNR_HEADER $header] {
    if {[info exists ::env($name)]} {
        file mkdir [file dirname $::env($name)]
        set channel [open $::env($name) w]
        puts $channel $text
        close $channel
    }
}
puts [format "Recovery and removal checked at %d clear and preset pins" [llength $clears]]
puts ""

# A layout that misses the clock or the routing is a failed run. Setup and
# recovery at BC are not in the table but count towards Met.
if {$met ne "yes" || $clean ne "yes"} {
    puts "pnr_report: $design misses its layout targets"
    exit 1
}
