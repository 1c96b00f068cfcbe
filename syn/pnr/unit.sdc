current_design $::env(DESIGN_NAME)

# 614.4 MHz, times in ps
set clock_period 1627.6

# port budget: a path that crosses a unit boundary gets 35 % of the period outside the unit,
# so the unit keeps 65 % for its own side. the minimum is one flop's clock-to-q at the fast
# corner, so hold is checked against the neighbour's launch.
set port_max [expr {$clock_period * 0.35}]
set port_min 15.0

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 30.0 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk_i]]
set_input_delay -max $port_max -clock core_clock $data_inputs
set_input_delay -min $port_min -clock core_clock $data_inputs
set_output_delay -max $port_max -clock core_clock [all_outputs]
set_output_delay -min $port_min -clock core_clock [all_outputs]
