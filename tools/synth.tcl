# ============================================================================
# synth.tcl : gatesyn synthesis and timing reports of one top
# ============================================================================
# Run as: gatesyn tools/synth.tcl TOP FILELIST OUTDIR SDC
# The cells come from the environment: SYNTH_LIBS, SYNTH_MACRO_LIBS,
# SYNTH_LEFS, SYNTH_DONT_USE, SYNTH_DEFINES, SYNTH_THREADS and SYNTH_EFFORT.

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
if {[llength $argv] != 4} {
    puts "ERROR: usage: gatesyn tools/synth.tcl TOP FILELIST OUTDIR SDC"
    exit 3
}
lassign $argv top filelist outdir sdc

proc setting {name {default ""}} {
    if {[info exists ::env($name)] && [string trim $::env($name)] ne ""} {
        return [string trim $::env($name)]
    }
    if {$default eq ""} {
        puts "ERROR: $name is not set"
        exit 3
    }
    return $default
}

set std_libs    [setting SYNTH_LIBS]
set macro_libs  [setting SYNTH_MACRO_LIBS]
set lefs        [setting SYNTH_LEFS]
set dont_use    [setting SYNTH_DONT_USE]
set defines     [setting SYNTH_DEFINES]
set threads     [setting SYNTH_THREADS 1]
set effort      [setting SYNTH_EFFORT medium]

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
source [file join [file dirname [info script]] filelist.tcl]
read_list $filelist 1

# The macros come from their Liberty models, so their simulation models
# must not be among the sources.
set macro_names {}
foreach lib $macro_libs {
    lappend macro_names [file rootname [file tail $lib]]
}
foreach source $sources {
    if {[file rootname [file tail $source]] in $macro_names} {
        puts "ERROR: $source is a simulation model of a macro"
        exit 3
    }
}

# A unit that is not yet in the file list fails here with a plain message.
set declared 0
foreach source $sources {
    if {![file isfile $source]} {
        puts "ERROR: missing source $source"
        exit 3
    }
    set channel [open $source r]
    set text [read $channel]
    close $channel
    if {[regexp -line "^\\s*module\\s+$top\\M" $text]} {
        set declared 1
    }
}
if {!$declared} {
    puts "ERROR: module $top is declared in no file of $filelist"
    exit 3
}

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# Standard cells first, since the first library sets the units.
read_liberty -dont_use $dont_use $std_libs
read_liberty $macro_libs
read_lef $lefs

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set read_options [list -top $top -ignore_assertions]
foreach define $defines {
    lappend read_options -define $define
}
foreach parameter $parameters {
    lappend read_options -parameter $parameter
}
foreach dir $includes {
    lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$sources

set_design_rules -same_polarity
set_thread_count $threads

# ----------------------------------------------------------------------------
# Constraints and synthesis
# ----------------------------------------------------------------------------
read_sdc $sdc
synthesize -effort $effort

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
file mkdir $outdir
write_netlist $outdir/netlist.v
report_results                     > $outdir/results.txt
report_cell_usage                  > $outdir/cells.txt
report_memories                    > $outdir/memories.txt
report_estimate -path_count 4      > $outdir/estimate.txt
report_checks -path_count 3        > $outdir/timing.txt
report_checks -path_count 100 -format end > $outdir/endpoints.txt

# ----------------------------------------------------------------------------
# Widest nets
# ----------------------------------------------------------------------------
# Clock nets are left out, since the clock tree buffers them anyway.
set clock_nets {}
foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
        lappend clock_nets [get_full_name $source]
    }
}
set wide_nets {}
foreach net [get_nets *] {
    set name [get_full_name $net]
    if {$name in $clock_nets} {
        continue
    }
    lappend wide_nets [list [expr {int([get_property $net fanout])}] $name]
}
set wide_nets [lrange [lsort -integer -decreasing -index 0 $wide_nets] 0 19]
# Generated net names say little, so each net is named by its source: the
# port or register behind any buffers and inverters, or else the gate and
# the sources of its inputs.
proc driver_pin {net} {
    set pins [$net pin_iterator]
    set driver ""
    while {[$pins has_next]} {
        set pin [$pins next]
        if {[$pin is_driver]} {
            set driver $pin
        }
    }
    $pins finish
    return $driver
}

proc cell_inputs {cell} {
    set inputs {}
    set pins [$cell pin_iterator]
    while {[$pins has_next]} {
        set pin [$pins next]
        if {[$pin is_load]} {
            lappend inputs $pin
        }
    }
    $pins finish
    return $inputs
}

proc net_source {net} {
    for {set step 0} {$step < 16} {incr step} {
        set pin [driver_pin $net]
        if {$pin eq ""} {
            return [list undriven ""]
        }
        if {[$pin is_top_level_port]} {
            return [list port [get_full_name $pin]]
        }
        set cell [$pin instance]
        set inputs [cell_inputs $cell]
        set passes [expr {[get_property $cell is_buffer] || [get_property $cell is_inverter]}]
        if {!$passes || [llength $inputs] != 1} {
            break
        }
        set net [[lindex $inputs 0] net]
    }
    set name [get_full_name $cell]
    if {[string match _* $name]} {
        return [list gate $cell]
    }
    regsub {\$_[A-Z0-9_]+_$} $name {} name
    return [list register $name]
}

proc net_origin {name} {
    lassign [net_source [get_nets $name]] kind source
    if {$kind ne "gate"} {
        return $source
    }
    set feeds {}
    foreach pin [cell_inputs $source] {
        lassign [net_source [$pin net]] feed_kind feed
        lappend feeds [expr {$feed_kind eq "gate" ? [get_full_name $feed] : $feed}]
    }
    set gate [get_property $source ref_name]
    if {$feeds eq ""} {
        return "$gate (constant)"
    }
    return "$gate of [join [lsort -unique $feeds] {, }]"
}

set channel [open $outdir/fanout.txt w]
foreach entry $wide_nets {
    lassign $entry fanout name
    puts $channel [format "%8d  %s" $fanout [net_origin $name]]
}
close $channel
