# Port timing and repair after the clock tree

# Tie the port delays to a flop's clock arrival
source $::env(SK_PNR_DIR)/port_delays.tcl
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement
sk_port_delays [sk_port_reference]

# Repair setup and hold, then legalize
repair_timing_helper
detailed_placement
check_placement -verbose
