# Worst slack of each corner at a stage

# Name the report after the running step. The flow keeps the log of the
# running step under a .tmp.log name, and steps of one unit never overlap.
set stage_logs [glob -nocomplain -directory $::env(LOG_DIR) *.tmp.log]
if { [llength $stage_logs] == 1 } {
    set stage_name [file rootname [file rootname [file tail [lindex $stage_logs 0]]]]
} else {
    set stage_name stage
}

# Write slack, total negative slack and failing endpoints per corner
set stage_file [open $::env(REPORTS_DIR)/${stage_name}_corners.rpt w]
foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
        set slack [sta::worst_slack -$min_max -corner $corner]
        set tns [sta::total_negative_slack -$min_max -corner $corner]
        set failing [llength [find_timing_paths -path_delay $min_max -corner $corner \
            -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.001]]
        puts $stage_file [format "corner %s %s %.1f tns %.1f failing %d" \
            $corner $check $slack $tns $failing]
    }
}

# Write the cell count, cell area, core area and utilization
set block [ord::get_db_block]
set core_area [expr {[[$block getCoreArea] area] / pow([$block getDbUnitsPerMicron], 2)}]
set cell_area [expr {[rsz::design_area] * 1e12}]
puts $stage_file [format "instances %d area %.0f core %.0f utilization %.1f" \
    [llength [$block getInsts]] $cell_area $core_area [expr {100.0 * $cell_area / $core_area}]]
close $stage_file
