# Event and register unit layout constraints

# Clock at 450 MHz (ps)
set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold is checked with 10 ps of uncertainty because jitter does not act
# between launch and capture on the same edge, and the built clock tree
# gives the real skew.
set_clock_uncertainty -hold 10 [get_clocks clk]

set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set unit_outputs [all_outputs]

# Split the period at the unit boundary
# A path between two units is shared evenly, so each input arrives after the
# sending unit's half of the period and each output must leave in this unit's
# half. Budgets of the whole period at both ends would let the two units
# together use twice the period. The reset is timed like data, because it
# comes from the synchronizer flop in the top and its tree is built here.
set_input_delay -clock clk -max [expr {$clk_period / 2}] $unit_inputs
set_output_delay -clock clk -max [expr {$clk_period / 2}] $unit_outputs

# Give the block's own budget to ports that are block ports
# The AXI4-Lite ports, irq and the record stream connect straight to the
# block's ports, where the block constraints allow 600 ps outside. The
# readies are driven from rst_n through one gate, so that path only passes
# through this unit and has no neighbour to share the period with. The reset
# keeps its half period, and the ready gets the rest less the block's output
# budget.
set block_delay 600
set block_inputs [get_ports {s_axil_awaddr* s_axil_awvalid s_axil_wdata* s_axil_wstrb*
  s_axil_wvalid s_axil_bready s_axil_araddr* s_axil_arvalid s_axil_rready m_axis_rec_tready}]
set block_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid
  s_axil_arready s_axil_rdata* s_axil_rresp* s_axil_rvalid m_axis_rec_tvalid m_axis_rec_tdata*
  m_axis_rec_tlast irq}]
set_input_delay -clock clk -max $block_delay $block_inputs
set_output_delay -clock clk -max $block_delay $block_outputs

# Set minimum delays for hold
# The shortest input path is a neighbour's flop driving the port directly.
# It is taken as 60 ps after the clock root, for its share of the clock tree
# and its clock-to-q at the fast corner. An output can go straight into a
# neighbour's flop, whose hold time the hold uncertainty covers.
set_input_delay -clock clk -min 60 $unit_inputs
set_output_delay -clock clk -min 0 $unit_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 4 $unit_outputs
