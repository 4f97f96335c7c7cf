# ============================================================================
# pnr_routed_repair.tcl : laypnr timing repair on the routed layout
# ============================================================================
# Runs as the flow's hook after detailed routing. The stock flow repairs
# timing last on global routes, and hold buffers put in there can leave
# setup short once the routed wires are extracted. No hold margin is kept,
# because the repair times the same extraction as the final report.

repair_routed_timing \
    -extract_args [list -ext_model_file $::env(RCX_RULES)] \
    -route_args   $::all_args
