# Gavotte-CC timing, 600 MHz on one clock

set clock_period 1667
set input_max [expr {0.3 * $clock_period}]
set input_min 20
set output_max [expr {0.3 * $clock_period}]
set output_min 20

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
