# ============================================================================
# synth_path.tcl : gatesyn timing of one path of a written netlist
# ============================================================================
# Run as: gatesyn tools/synth_path.tcl TOP NETLIST SDC STARTPOINT ENDPOINT

lassign $argv top netlist sdc startpoint endpoint

read_liberty $env(SYNTH_LIBS)
read_liberty $env(SYNTH_MACRO_LIBS)
read_rtl -top $top $netlist
link_design -as_written
read_sdc $sdc
report_checks -from [list $startpoint] -to [list $endpoint]
