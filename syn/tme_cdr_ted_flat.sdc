# 531.25 MHz line clock, times in ps, for the timing detector synthesized alone
create_clock -name clk -period 1882 [get_ports clk]

set data_inputs [get_ports {rst_n obs_* cfg_* state_*}]
set data_outputs [get_ports {sums_*}]

set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 500 $data_outputs
set_output_delay -clock clk -min 50 $data_outputs

# RESETS
# Layout builds the reset tree, so the reset net is ideal here and the logic
# behind it is timed like data.
set_ideal_network [get_ports rst_n]
