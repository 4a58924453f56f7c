# Akebia-EC timing constraints (ASAP7, times in ps)

set clock_period 2083

# port budgets
set input_delay_max 625
set input_delay_min 50
set output_delay_max 625

# Outputs hold until the receiver's minimum input delay has passed.
set output_delay_min [expr {-$input_delay_min}]

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# data inputs and outputs
set data_inputs [get_ports {s_axis_t*_i m_axis_tready_i stat_axis_tready_i p*_i}]

set_input_delay -max $input_delay_max -clock clk_i $data_inputs
set_input_delay -min $input_delay_min -clock clk_i $data_inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# reset
set_input_delay -max $input_delay_max -clock clk_i [get_ports rst_ni]
set_input_delay -min $input_delay_min -clock clk_i [get_ports rst_ni]

# rst_ni only reaches the asynchronous clear of the two-flop reset
# synchronizer, which re-times its release, so no path from the pin has to
# meet a clock edge. The synchronized reset that fans out to the design is
# timed as usual.
set_false_path -from [get_ports rst_ni]
