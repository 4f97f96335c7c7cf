# ============================================================================
# macro_fence.tcl : keep macros a set distance inside the core
# ============================================================================
# Runs as the flow's macro placement hook, before the macro placer reads its
# settings. A unit that sets EBL_MACRO_INSET gets a fence that many microns
# inside each core edge, because register files placed against the edge left
# spacing faults on M4 between their pins and the port pins there.

set inset 0.0
if { [info exists ::env(EBL_MACRO_INSET)] } {
    set inset $::env(EBL_MACRO_INSET)
}

if { $inset > 0.0 } {
    set block [ord::get_db_block]
    set dbu   [$block getDefUnits]
    set core  [$block getCoreArea]

    set ::env(RTLMP_FENCE_LX) [expr {[$core xMin] / double($dbu) + $inset}]
    set ::env(RTLMP_FENCE_LY) [expr {[$core yMin] / double($dbu) + $inset}]
    set ::env(RTLMP_FENCE_UX) [expr {[$core xMax] / double($dbu) - $inset}]
    set ::env(RTLMP_FENCE_UY) [expr {[$core yMax] / double($dbu) - $inset}]
    puts "macro fence: $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY)\
          $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY)"
}
