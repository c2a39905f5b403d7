# Skive-IPsec timing constraints

# Clock at 450 MHz (ASAP7 time unit is ps)
set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

set_input_delay -clock clk -max 600 $data_inputs
set_input_delay -clock clk -min 60 $data_inputs
set_output_delay -clock clk -max 600 $data_outputs
set_output_delay -clock clk -min 40 $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# Reset timing is left out until the reset tree is buffered in layout, because
# before placement its fanout of every control flop gives slack figures that
# mean nothing. The reset enters through a two-stage synchronizer.
set_input_delay -clock clk -max 600 [get_ports rst_n]
set_input_delay -clock clk -min 60 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
