# ============================================================================
# pnr_synth.tcl : gatesyn run of the layout build
# ============================================================================
# Run as: gatesyn tools/pnr_synth.tcl FILELIST OUTDIR SDC PARAMETERS UNITS
#         [KEEP_UNITS [BORDERS]]
# PARAMETERS is a list of NAME=VALUE for ebl_hif, UNITS the modules that
# keep their own ports, one layout each, KEEP_UNITS those of them whose
# registers all stay, and BORDERS the port times of an earlier run. Cells
# come from the environment as in synth.tcl.

if {[llength $argv] < 5 || [llength $argv] > 7} {
    puts "ERROR: usage: gatesyn tools/pnr_synth.tcl FILELIST OUTDIR SDC PARAMETERS UNITS \[KEEP_UNITS \[BORDERS\]\]"
    exit 3
}
lassign $argv filelist outdir sdc top_parameters units keep_units borders

foreach name {SYNTH_LIBS SYNTH_MACRO_LIBS SYNTH_LEFS SYNTH_DONT_USE SYNTH_DEFINES} {
    if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
        puts "ERROR: $name is not set"
        exit 3
    }
}
set defines $::env(SYNTH_DEFINES)
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 1}]

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
source [file join [file dirname [info script]] filelist.tcl]
read_list $filelist 1
lappend parameters {*}$top_parameters

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
read_liberty -dont_use $::env(SYNTH_DONT_USE) $::env(SYNTH_LIBS)
read_liberty $::env(SYNTH_MACRO_LIBS)
read_lef $::env(SYNTH_LEFS)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# Each unit keeps the ports of its text, so that its layout and its proof
# see the same borders as the RTL.
set_keep_hierarchy -ports {*}$units

set read_options [list -top ebl_hif -ignore_assertions]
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

# Registers that are constant or equal from reset on, or unread, are dropped
# by default, and the proof of such a unit against the RTL then finds no
# partner for them. In the units named here every register keeps its cell.
# The register policy acts on the whole block, so the registers are marked
# one by one instead.
foreach unit $keep_units {
    set instances [get_cells -hierarchical -filter "ref_name == $unit" *]
    if {[llength $instances] == 0} {
        puts "ERROR: no instance of $unit to keep registers in"
        exit 3
    }
    foreach instance $instances {
        set name [get_full_name $instance]
        set registers [get_cells -filter "ref_name == register" $name/*]
        if {[llength $registers] == 0} {
            puts "ERROR: no registers found in $name"
            exit 3
        }
        set_dont_touch $registers
        puts "Keeping [llength $registers] registers of $name"
    }
}

read_sdc $sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The port times of a run without kept registers hold the other units to
# the netlists that they have there.
file mkdir $outdir
if {$borders ne ""} {
    synthesize -borders $borders
} else {
    synthesize
}

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
write_netlist $outdir/netlist.v
write_netlist -flat $outdir/netlist_flat.v
report_borders                     > $outdir/borders.txt
report_results                     > $outdir/results.txt
report_cell_usage                  > $outdir/cells.txt
report_memories                    > $outdir/memories.txt
report_estimate -path_count 4      > $outdir/estimate.txt
