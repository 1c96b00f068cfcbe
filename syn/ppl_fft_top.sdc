current_design ppl_fft_top

# 614.4 MHz, times in ps
set clock_period 1627.6
set input_max [expr {$clock_period * 0.30}]
set input_min 20.0
set output_max [expr {$clock_period * 0.30}]
set output_min 20.0

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 30.0 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# the reset is asynchronous at every flop and is released by a synchronizer outside the block
set_input_delay -max $input_max -clock core_clock [get_ports rst_ni]
set_input_delay -min $input_min -clock core_clock [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
