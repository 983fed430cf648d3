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
if {[llength $failures] > 0} {
    exit 1
}
set met [expr {min($setup_wns, $setup_fast, $hold_wns, $hold_slow) >= 0 ? "yes" : "no"}]
set clean [expr {$drc_count == 0 && $unrouted == 0 ? "yes" : "no"}]

puts ""
puts "| Unit | Cells | RAM macros | Core area (um2) | Utilization | Setup WNS at WC (ps) | Setup TNS at WC (ps) | Hold WNS at BC (ps) | Hold WNS at WC (ps) | Router DRC | Unrouted nets | Clock period (ps) | Met | Version |"
puts "| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |"
puts [format "| %s | %d | %d | %.0f | %.1f%% | %+.1f | %.1f | %+.1f | %+.1f | %d | %d | %.0f | %s | %s |" \
    $design $cells $macros $core_area [expr {100.0 * $utilization}] \
    $setup_wns $setup_tns $hold_wns $hold_slow $drc_count $unrouted $period $met $commit]
puts ""

# A layout that misses the clock or the routing is a failed run. Setup at BC
# is not in the table but counts towards Met.
if {$met ne "yes" || $clean ne "yes"} {
    puts "pnr_report: $design misses its layout targets"
    exit 1
}
