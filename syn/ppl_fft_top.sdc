current_design ppl_fft_top

# 614.4 MHz, times in ps
set clock_period 1627.6
set input_max [expr {$clock_period * 0.30}]
set input_min 20.0
set output_max [expr {$clock_period * 0.30}]
set output_min 20.0

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 30.0 [get_clocks core_clock]

# rst_ni is released synchronously to clk_i by the system and also gates the register
# port's READYs and every FIFO push, so it is timed like any other input
set_input_delay -max $input_max -clock core_clock [all_inputs -no_clocks]
set_input_delay -min $input_min -clock core_clock [all_inputs -no_clocks]
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
