# CLOCK
create_clock -name clk_i -period 2222 [get_ports clk_i]  ;# ps, the unit of the ASAP7 libraries
set_clock_uncertainty -setup 60 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]  ;# fF

# INPUT DELAYS
set_input_delay -clock clk_i -max 660 [all_inputs -no_clocks]
set_input_delay -clock clk_i -min 40 [all_inputs -no_clocks]

# OUTPUT DELAYS
set_output_delay -clock clk_i -max 660 [all_outputs]
set_output_delay -clock clk_i -min -15 [all_outputs]

# EXCEPTIONS
# At the top each reset input passes its own synchronizer, so paths from the
# reset ports are asynchronous and need not meet the clock. A unit laid out
# alone has no preset_ni, and its rst_ni comes from a synchronizer flop, so
# there it is timed like any other input.
if {[llength [get_ports -quiet preset_ni]] > 0} {
  set_false_path -from [get_ports {rst_ni preset_ni}]
}
