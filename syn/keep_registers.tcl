# ============================================================================
# keep_registers.tcl : hold every register through the floorplan step
# ============================================================================
# The floorplan step removes logic on which no output depends, registers
# included, and so would take out the registers that synthesis keeps for the
# proof against the RTL. Given as both PRE_FLOORPLAN_TCL and
# POST_FLOORPLAN_TCL, this marks every register on the first call and clears
# the marks on the second, so that the later repair steps can still size
# them.

set hold [expr {![info exists ::ebl_registers_held]}]

set count 0
foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isSequential]} {
        $inst setDoNotTouch $hold
        incr count
    }
}

if {$hold} {
    set ::ebl_registers_held 1
    puts "Holding $count registers through the floorplan"
} else {
    unset ::ebl_registers_held
    puts "Released $count registers"
}
