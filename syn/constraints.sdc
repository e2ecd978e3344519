# Ribadeo-HTM timing constraints, times in ps

# Clock of the controller and its coherence port, 384 MHz
# The flow reads the period for ABC from a line of the form "set clk_period".
set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: the core, home node and APB launch from and capture into flops
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 780 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 780 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]
