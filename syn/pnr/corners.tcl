# ============================================================================
# corners.tcl : setup and hold slack of the layout per corner
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file readable $spef]} {
    error "missing parasitics $spef"
}
read_spef $spef

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
    set scene [sta::find_scene $corner]
    foreach {check min_max} {setup max hold min} {
        set worst [sta::format_time [sta::worst_slack_scene $scene $min_max] 2]
        set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 2]
        puts $report [format "%-4s %-6s worst_slack %10s total_negative_slack %12s" \
            $corner $check $worst $total]
    }
}

# Recovery and removal against the timed rst_n, at both corners
foreach corner $::env(CORNERS) {
    foreach {check min_max} {recovery max removal min} {
        set paths [find_timing_paths -path_delay $min_max -path_group asynchronous \
            -group_path_count 1 -scenes $corner]
        if {[llength $paths] == 0} {
            error "no $check check at $corner, rst_n reaches no flop"
        }
        # the slack property is already in the user's time unit
        set worst [format "%.2f" [get_property [lindex $paths 0] slack]]
        puts $report [format "%-4s %-8s worst_slack %10s" $corner $check $worst]
    }
}
close $report

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
    set name [string tolower $corner]
    report_checks -path_delay max -scenes $corner -format full_clock_expanded \
        > $::env(REPORTS_DIR)/6_corners_setup_$name.rpt
    report_checks -path_delay min -scenes $corner -format full_clock_expanded \
        > $::env(REPORTS_DIR)/6_corners_hold_$name.rpt
    report_checks -path_delay max -path_group asynchronous -scenes $corner \
        -format full_clock_expanded > $::env(REPORTS_DIR)/6_corners_recovery_$name.rpt
    report_checks -path_delay min -path_group asynchronous -scenes $corner \
        -format full_clock_expanded > $::env(REPORTS_DIR)/6_corners_removal_$name.rpt
}
