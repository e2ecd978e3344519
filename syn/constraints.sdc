# Ribadeo-HTM timing constraints, times in ps

# Clock of the controller and its coherence port, 384 MHz
# The flow reads the period for ABC from a line of the form "set clk_period".
set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets against a flop of this block
# The core, home node and APB launch from and capture into flops behind a
# clock tree like ours, so every port delay is taken from the clock pin of
# one of our own flops (-reference_pin). Once the tree is built that pin's
# arrival is the tree's delay at the corner being timed, 130 ps or so at BC
# and more at WC, so hold and setup at each corner see matching trees on
# both sides. A fixed source latency cannot do this, because it is one value
# for both corners. Before the tree exists the pin is ideal at 0 ps like
# every other sink. A block without flops takes the budgets from the ideal
# clock edge.
#
# The minimum budgets compose from one block to the next. An input assumes
# that its data changes no sooner than 50 ps after the edge. An output has a
# minimum delay of 0 ps, so with the 50 ps uncertainty its data must not
# change sooner than 50 ps after the edge, which is what the next block's
# input assumes. A path from a flop of one unit into a flop of another is
# thus held by the two unit layouts together, with the clock trees of the
# units taken as equal.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set port_flops [get_cells -quiet -filter "ref_name =~ DFF*" \
  [all_registers -edge_triggered]]
if {[llength $port_flops] > 0} {
  set port_ref [get_pins -of_objects [lindex $port_flops 0] -filter "direction == input && is_clock"]
  set_input_delay -max 780 -clock clk -reference_pin $port_ref $data_inputs
  set_input_delay -min 50 -clock clk -reference_pin $port_ref $data_inputs
  set_output_delay -max 780 -clock clk -reference_pin $port_ref [all_outputs]
  set_output_delay -min 0 -clock clk -reference_pin $port_ref [all_outputs]
} else {
  set_input_delay -max 780 -clock clk $data_inputs
  set_input_delay -min 50 -clock clk $data_inputs
  set_output_delay -max 780 -clock clk [all_outputs]
  set_output_delay -min 0 -clock clk [all_outputs]
}
