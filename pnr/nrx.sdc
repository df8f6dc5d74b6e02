# WORD CLOCK
set clock_period 2409
create_clock -name clk -period $clock_period [get_ports clk_i]

# CLOCK UNCERTAINTY
# The clock is propagated after the clock tree is built, so the skew is timed
# and the uncertainty keeps the word clock's period jitter of 30 ps and a
# margin of 20 ps for extraction and the router's estimates. Jitter does not
# enter a hold check, whose launch and capture come from one edge, so hold
# keeps the margin alone. These are customary allowances, not figures of the
# requirements.
set clock_jitter 30
set timing_margin 20
set_clock_uncertainty -setup [expr {$clock_jitter + $timing_margin}] [get_clocks clk]
set_clock_uncertainty -hold $timing_margin [get_clocks clk]

# PORT BUDGET
# Inputs and outputs take 30% of the period at most and 50 ps at least, as in
# synthesis. Every port is driven and loaded like a neighbouring block's.
set max_port_delay [expr {0.30 * $clock_period}]
set min_port_delay 50

set_input_delay -max $max_port_delay -clock clk [all_inputs -no_clocks]
set_input_delay -min $min_port_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $max_port_delay -clock clk [all_outputs]
set_output_delay -min $min_port_delay -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# RESETS
# Until the reset trees are built only data pins are timed. The port reset
# and every recovery and removal check are cut here and restored before the
# clock tree is built (resets.tcl).
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]

# DESIGN RULES
set_max_transition 320 [current_design]
