# ============================================================================
# ebl_inval_macros.tcl : hand placement of the invalidation unit's macros
# ============================================================================
# Runs as the macro placement hook of ebl_inval in place of macro_fence.tcl.
# Every macro is fixed here, so the macro placer skips its own run, and the
# halos are drawn here as well.
#
# The register files have their signal pins on M4 along one long side, each
# 0.024 um wide and 0.024 um from the end of a supply rail. Where an M5
# track ran over that column or just inside it, the router left hundreds of
# spacing faults at the pins of the 128x64 register file. Each macro is
# therefore placed with its pin column halfway between two M5 tracks and
# every pin centre on an M4 track.

set block [ord::get_db_block]
set dbu   [$block getDefUnits]
set core  [$block getCoreArea]

set inset 25.0
if { [info exists ::env(EBL_MACRO_INSET)] && $::env(EBL_MACRO_INSET) > 0.0 } {
    set inset $::env(EBL_MACRO_INSET)
}

# ----------------------------------------------------------------------------
# Track grid
# ----------------------------------------------------------------------------
proc track_grid { layer_name direction } {
    set layer [[ord::get_db_tech] findLayer $layer_name]
    set grid  [[ord::get_db_block] findTrackGrid $layer]
    set lines [expr {$direction == "x" ? [$grid getGridX] : [$grid getGridY]}]
    return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

proc snap_offset { value grid } {
    lassign $grid origin pitch
    set steps [expr {round(double($value - $origin) / $pitch)}]
    return [expr {$origin + $steps * $pitch - $value}]
}

lassign [track_grid M5 x] origin pitch
set grid_x [list [expr {$origin + $pitch / 2}] $pitch]
set grid_y [track_grid M4 y]

# ----------------------------------------------------------------------------
# Placement of one macro
# ----------------------------------------------------------------------------
# x and y are the lower left corner in dbu. The macro is moved by less than
# one track so that its first signal pin sits on both grids, and is then
# fixed so that the macro placer keeps it. Cells keep the halo clear on the
# pin side only, because the other sides face the core edge or a macro.
proc place_on_tracks { name orient x y } {
    set inst [[ord::get_db_block] findInst $name]
    if { $inst == "NULL" } {
        error "no macro $name"
    }
    $inst setOrient $orient
    $inst setLocation $x $y

    foreach iterm [$inst getITerms] {
        if { [[$iterm getMTerm] getSigType] == "SIGNAL" } {
            set box [$iterm getBBox]
            break
        }
    }
    set center_x [expr {([$box xMin] + [$box xMax]) / 2}]
    set center_y [expr {([$box yMin] + [$box yMax]) / 2}]
    set pins_left [expr {$center_x < ([[$inst getBBox] xMin] + [[$inst getBBox] xMax]) / 2}]
    set dx [snap_offset $center_x $::grid_x]
    set dy [snap_offset $center_y $::grid_y]
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus FIRM

    set halo [expr {round([lindex $::env(MACRO_PLACE_HALO) 0] * $::dbu)}]
    set box  [$inst getBBox]
    if { $pins_left } {
        set blockage [odb::dbBlockage_create [ord::get_db_block] [expr {[$box xMin] - $halo}] \
                          [$box yMin] [$box xMin] [$box yMax] $inst]
    } else {
        set blockage [odb::dbBlockage_create [ord::get_db_block] [$box xMax] [$box yMin] \
                          [expr {[$box xMax] + $halo}] [$box yMax] $inst]
    }
    $blockage setSoft
    return $inst
}

# Stacks macros upwards from y. The supply rails at the top and bottom of
# a register file are wide metal on M4, which needs 0.072 um to the next
# macro, so each macro starts two M4 tracks above the one below.
proc place_column { names orient x y } {
    set step [lindex $::grid_y 1]
    foreach name $names {
        set inst [place_on_tracks $name $orient $x $y]
        set top  [expr {[[$inst getBBox] yMax] + 2 * $step}]
        set y    [expr {$top + ($step - $top % $step) % $step}]
    }
}

proc column_height { names } {
    set height 0
    foreach name $names {
        set master [[[ord::get_db_block] findInst $name] getMaster]
        set height [expr {$height + [$master getHeight] + 3 * [lindex $::grid_y 1]}]
    }
    return $height
}

proc macro_width { name } {
    return [[[[ord::get_db_block] findInst $name] getMaster] getWidth]
}

# ----------------------------------------------------------------------------
# Columns
# ----------------------------------------------------------------------------
# Four columns, pins facing the two open channels. The outer columns keep
# their backs to the core edge, the inner two stand back to back.
set fetch  {}
set fault  {}
set status {}
foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
        continue
    }
    switch -glob -- [$inst getName] {
        u_fetch.* { lappend fetch  [$inst getName] }
        u_fault.* { lappend fault  [$inst getName] }
        u_txwr.*  { lappend status [$inst getName] }
        default   { error "no column for macro [$inst getName]" }
    }
}
set fetch  [lsort -dictionary $fetch]
set fault  [lsort -dictionary $fault]
set status [lsort -dictionary $status]
if { [llength $fetch] != 8 || [llength $fault] != 4 || [llength $status] != 2 } {
    error "expected 8, 4 and 2 macros, found [llength $fetch], [llength $fault], [llength $status]"
}

set columns [list \
    [lrange $fetch 0 3] MY \
    [lrange $fetch 4 7] R0 \
    $fault              MY \
    $status             R0]

set lx     [$core xMin]
set ux     [$core xMax]
set middle [expr {([$core yMin] + [$core yMax]) / 2}]
set center [expr {($lx + $ux) / 2}]
set gap    [expr {round($inset * $dbu)}]
set width  [macro_width [lindex $fetch 0]]
# Snapping moves a macro by up to half an M5 pitch, so the two inner
# columns start two pitches apart and cannot overlap.
set back   [expr {2 * [lindex $grid_x 1]}]

set left_x [list \
    [expr {$lx + $gap}] \
    [expr {$center - $width - $back / 2}] \
    [expr {$center + $back / 2}] \
    [expr {$ux - $gap - $width}]]

foreach { names orient } $columns x $left_x {
    set y [expr {$middle - [column_height $names] / 2}]
    place_column $names $orient $x $y
}

foreach inst [$block getInsts] {
    if { [[$inst getMaster] isBlock] } {
        set box [$inst getBBox]
        puts [format "macro %-60s %-4s %9.3f %9.3f" [$inst getName] [$inst getOrient] \
                  [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}]]
        if { [$inst getPlacementStatus] != "FIRM" } {
            error "macro [$inst getName] has no hand placement"
        }
        if { [$box xMin] < [$core xMin] || [$box yMin] < [$core yMin] ||
             [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax] } {
            error "macro [$inst getName] lies outside the core; the die is too small"
        }
    }
}
