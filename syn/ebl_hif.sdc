# ============================================================================
# ebl_hif.sdc : clock and port timing of ebl_hif
# ============================================================================
# Times are in ps, the unit of the ASAP7 libraries. Unit tops are synthesized
# with this file too, so each unit port gets the budget of a top-level port.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period       1876
set clock_port         [get_ports clk]

create_clock -name clk -period $clock_period $clock_port

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Both sides are registered, so a fifth of the period is kept for the wires
# and the other side's clock-to-output time. The minimum input delay is the
# other side's fastest clock-to-output time, and the negative minimum output
# delay is the hold time of the flop that captures our outputs.
set input_delay_max    375
set input_delay_min    50
set output_delay_max   375
set output_delay_min   -20

set data_inputs        [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
