# Skive-IPsec unit layout constraints

# Clock at 450 MHz (ps)
set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Set the port delays, which the layout ties to a flop's clock pin once the
# clock tree is built
source $::env(SK_PNR_DIR)/port_delays.tcl
sk_port_delays

# Drive and load
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 4 [all_outputs]
