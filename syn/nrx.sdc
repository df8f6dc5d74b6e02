# WORD CLOCK
set clock_period 2409
create_clock -name clk -period $clock_period [get_ports clk_i]

# CLOCK UNCERTAINTY
# The word clock comes from the SerDes clock, so setup keeps room for a
# period jitter of 30 ps, about 1.2% of the period, and for a skew allowance
# of 50 ps until the clock tree is built. Jitter does not enter a hold check,
# whose launch and capture come from one edge, so hold keeps the skew
# allowance alone. These are customary allowances, not figures of the
# requirements.
set clock_jitter 30
set skew_allowance 50
set_clock_uncertainty -setup [expr {$clock_jitter + $skew_allowance}] [get_clocks clk]
set_clock_uncertainty -hold $skew_allowance [get_clocks clk]

# PORT BUDGET
# Inputs and outputs take 30% of the period at most and 50 ps at least.
set max_port_delay [expr {0.30 * $clock_period}]
set min_port_delay 50

set_input_delay -max $max_port_delay -clock clk [all_inputs -no_clocks]
set_input_delay -min $min_port_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $max_port_delay -clock clk [all_outputs]
set_output_delay -min $min_port_delay -clock clk [all_outputs]

# RESETS
# Before placement only data pins are timed. The reset nets are unbuffered
# until the layout builds their trees, so the port reset and every recovery
# and removal check at an asynchronous reset pin are cut here and are timed
# after placement instead.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]

# DESIGN RULES
# The library's own transition limit. Without it synthesis leaves wide nets
# unbuffered for the layout, and the netlist times up to 200 ps worse than
# its layout estimate.
set_max_transition 320 [current_design]
