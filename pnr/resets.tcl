# RESET TIMING
# The repair after placement has buffered the reset nets, so the cuts of the
# constraints go and the port reset, recovery and removal are timed from the
# clock tree on.
unset_path_exceptions -from [get_ports rst_ni]
unset_path_exceptions -to [all_registers -async_pins]
