# ============================================================================
# pin_strips.tcl : keep M5 off the register files' pin columns
# ============================================================================
# Runs as the flow's hook before global routing. A register file has its
# signal pins in one M4 column, one pin every three M4 tracks, and nothing
# blocks M5 above it. Where the router took two neighbouring pins up to M5
# right beside the column, both via stubs fell on one M5 track and broke its
# end-of-line rules, which it could not clear in a full gcell. M5 is
# therefore blocked over each pin column and one micron outside it, so that
# every pin leaves on its own M4 track. The supply straps are cut out of the
# strips. The flow deletes routing blockages before its final report, so
# none reaches the GDS.

namespace eval ebl_pin_strips {
    variable block  [ord::get_db_block]
    variable dbu    [$block getDefUnits]
    variable layer  [[ord::get_db_tech] findLayer M5]
    variable outer  [expr {round(1.0 * $dbu)}]
    variable inner  [expr {round(0.2 * $dbu)}]
    variable strips 0

    # ------------------------------------------------------------------------
    # Supply straps on M5
    # ------------------------------------------------------------------------
    variable straps {}
    foreach net [$block getNets] {
        if { ![$net isSpecial] } {
            continue
        }
        foreach swire [$net getSWires] {
            foreach wire [$swire getWires] {
                if { ![$wire isVia] && [$wire getTechLayer] == $layer } {
                    lappend straps [list [$wire xMin] [$wire yMin] [$wire xMax] [$wire yMax]]
                }
            }
        }
    }

    # Pieces of the range low..high left after the straps near the box. The
    # straps are wide metal, so they keep the layer's wide spacing, and a
    # piece narrower than one wire is dropped.
    proc free_ranges { low bottom high top } {
        variable straps
        variable layer
        set ranges [list [list $low $high]]
        foreach strap $straps {
            lassign $strap strap_low strap_bottom strap_high strap_top
            set gap [$layer getSpacing [expr {max($strap_high - $strap_low, $high - $low)}]]
            if { $strap_high + $gap <= $low || $strap_low - $gap >= $high ||
                 $strap_top + $gap <= $bottom || $strap_bottom - $gap >= $top } {
                continue
            }
            set cut_low  [expr {$strap_low - $gap}]
            set cut_high [expr {$strap_high + $gap}]
            set kept {}
            foreach range $ranges {
                lassign $range from to
                if { $from < $cut_low } {
                    lappend kept [list $from [expr {min($to, $cut_low)}]]
                }
                if { $to > $cut_high } {
                    lappend kept [list [expr {max($from, $cut_high)}] $to]
                }
            }
            set ranges $kept
        }
        return [lmap range $ranges {
            if { [lindex $range 1] - [lindex $range 0] < [$layer getWidth] } {
                continue
            }
            set range
        }]
    }

    # ------------------------------------------------------------------------
    # One strip a register file
    # ------------------------------------------------------------------------
    foreach inst [$block getInsts] {
        if { ![string match fakeregfile_* [[$inst getMaster] getName]] } {
            continue
        }
        set pins {}
        foreach iterm [$inst getITerms] {
            if { [[$iterm getMTerm] getSigType] == "SIGNAL" } {
                set box [$iterm getBBox]
                lappend pins [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
            }
        }
        if { $pins == {} } {
            continue
        }
        set pin_low    [tcl::mathfunc::min {*}[lmap pin $pins {lindex $pin 0}]]
        set pin_bottom [tcl::mathfunc::min {*}[lmap pin $pins {lindex $pin 1}]]
        set pin_high   [tcl::mathfunc::max {*}[lmap pin $pins {lindex $pin 2}]]
        set pin_top    [tcl::mathfunc::max {*}[lmap pin $pins {lindex $pin 3}]]

        # The strip reaches out on the side where the pins are.
        set box [$inst getBBox]
        if { $pin_low - [$box xMin] < [$box xMax] - $pin_high } {
            set low  [expr {$pin_low - $outer}]
            set high [expr {$pin_high + $inner}]
        } else {
            set low  [expr {$pin_low - $inner}]
            set high [expr {$pin_high + $outer}]
        }
        set bottom [expr {$pin_bottom - $inner}]
        set top    [expr {$pin_top + $inner}]

        set pieces [free_ranges $low $bottom $high $top]
        foreach piece $pieces {
            lassign $piece from to
            odb::dbObstruction_create $block $layer $from $bottom $to $top
        }
        puts [format "pin strip %-72s %9.3f %9.3f %9.3f %9.3f  pieces %d" [$inst getName] \
                  [expr {$low / double($dbu)}] [expr {$bottom / double($dbu)}] \
                  [expr {$high / double($dbu)}] [expr {$top / double($dbu)}] [llength $pieces]]
        incr strips
    }
    if { $strips == 0 } {
        error "no register file found for the M5 pin strips"
    }
}
