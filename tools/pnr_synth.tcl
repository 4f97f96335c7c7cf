# ============================================================================
# pnr_synth.tcl : gatesyn run of the layout build
# ============================================================================
# Run as: gatesyn tools/pnr_synth.tcl FILELIST OUTDIR SDC PARAMETERS UNITS
# PARAMETERS is a list of NAME=VALUE for ebl_hif and UNITS the modules that
# keep their own ports, one layout each. Cells come from the environment as
# in synth.tcl.

if {[llength $argv] != 5} {
    puts "ERROR: usage: gatesyn tools/pnr_synth.tcl FILELIST OUTDIR SDC PARAMETERS UNITS"
    exit 3
}
lassign $argv filelist outdir sdc top_parameters units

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
read_sdc $sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
file mkdir $outdir
synthesize

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
write_netlist $outdir/netlist.v
write_netlist -flat $outdir/netlist_flat.v
report_results                     > $outdir/results.txt
report_cell_usage                  > $outdir/cells.txt
report_memories                    > $outdir/memories.txt
report_estimate -path_count 4      > $outdir/estimate.txt
