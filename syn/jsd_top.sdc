# CLOCK
set clock_period 2778
set clock_port [get_ports i_clk]

create_clock -name i_clk -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks i_clk]
set_clock_uncertainty -hold 10 [get_clocks i_clk]

# PORT DELAYS
# The reset is timed as a data input, since it is synchronous.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set input_delay_max [expr {0.40 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.40 * $clock_period}]
set output_delay_min 0

set_input_delay -clock i_clk -max $input_delay_max $data_inputs
set_input_delay -clock i_clk -min $input_delay_min $data_inputs
set_output_delay -clock i_clk -max $output_delay_max $data_outputs
set_output_delay -clock i_clk -min $output_delay_min $data_outputs

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
