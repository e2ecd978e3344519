# Ribadeo-HTM timing constraints, times in ps

# Clock of the controller and its coherence port, 384 MHz
# The flow reads the period for ABC from a line of the form "set clk_period".
set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: the core, home node and APB launch from and capture into flops
# Their flops sit behind a clock tree like ours, so the budgets are timed
# against a virtual clock with an insertion delay as source latency. Without
# it every input would need about 500 ps of hold buffers once our tree is
# built. The value lies between our tree's delay at the fast and the slow
# corner, so that hold can be met at both. Before the tree exists, clk gets
# the same ideal latency.
set port_latency 350
create_clock -name clk_ports -period $clk_period
set_clock_latency -source $port_latency [get_clocks clk_ports]
set_clock_latency $port_latency [get_clocks clk]
set_clock_uncertainty 50 [get_clocks clk_ports]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 780 -clock clk_ports $data_inputs
set_input_delay -min 50 -clock clk_ports $data_inputs
set_output_delay -max 780 -clock clk_ports [all_outputs]
set_output_delay -min 50 -clock clk_ports [all_outputs]
