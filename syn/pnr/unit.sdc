current_design $::env(DESIGN_NAME)

# 614.4 MHz, times in ps
set clock_period 1627.6

# port budget: a path that crosses a unit boundary gets 35 % of the period outside the unit,
# so the unit keeps 65 % for its own side (PNR_INPUT_SHARE sets the input share per unit).
# the minimum is a neighbour's clock-to-q at the fast corner.
set port_max [expr {$clock_period * 0.35}]
set port_min 15.0

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 30.0 [get_clocks core_clock]
set_clock_uncertainty -hold 10.0 [get_clocks core_clock]

# The neighbours' registers hang on the same clock tree as this unit's, so port delays are
# referenced to the clock pin of one register of the unit. After clock tree synthesis they
# then carry the unit's own insertion delay instead of starting at the ideal edge, which would
# turn every registered input into a hold violation.
set reference [lindex [all_registers -clock_pins] 0]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk_i]]
set_input_delay -max [expr {$clock_period * $::env(PNR_INPUT_SHARE)}] -clock core_clock \
  -reference_pin $reference $data_inputs
set_input_delay -min $port_min -clock core_clock -reference_pin $reference $data_inputs
set_output_delay -max $port_max -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min $port_min -clock core_clock -reference_pin $reference [all_outputs]
