# ============================================================================
# signoff.tcl : per-corner slack, cells and open nets after routing
# ============================================================================
# Runs as the flow's hook after the final report, on the extracted parasitics.

set signoff_file $::env(REPORTS_DIR)/ebl_signoff.rpt
set signoff      [open $signoff_file w]
set block        [ord::get_db_block]
set dbu          [$block getDefUnits]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fillers, taps and end caps are left out of both figures.
set cell_count  0
set macro_count 0
set cell_area   0.0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set type   [$master getType]
    if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type] ||
        [string match ENDCAP* $type] || [$master isFiller]} {
        continue
    }
    incr cell_count
    if {[$master isBlock]} {
        incr macro_count
    }
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $signoff [format "%-20s %d" cells $cell_count]
puts $signoff [format "%-20s %d" macros $macro_count]
puts $signoff [format "%-20s %.1f" area_um2 $cell_area]

# ----------------------------------------------------------------------------
# Slack by corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
    set setup [worst_slack -max -corner $corner]
    set hold  [worst_slack -min -corner $corner]
    puts $signoff [format "%-20s %.1f" setup_slack_ps_$corner $setup]
    puts $signoff [format "%-20s %.1f" hold_slack_ps_$corner $hold]
}

# ----------------------------------------------------------------------------
# Open nets
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $signoff [format "%-20s %d" unrouted_nets $unrouted]

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
close $signoff
foreach corner $::env(CORNERS) {
    file delete -force $::env(REPORTS_DIR)/ebl_paths_$corner.rpt
    report_checks -path_delay max -corner $corner -format full_clock_expanded \
        >> $::env(REPORTS_DIR)/ebl_paths_$corner.rpt
    report_checks -path_delay min -corner $corner -format full_clock_expanded \
        >> $::env(REPORTS_DIR)/ebl_paths_$corner.rpt
}
