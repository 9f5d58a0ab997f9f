# 531.25 MHz line clock, times in ps
create_clock -name clk -period 1882 [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 500 $data_outputs
set_output_delay -clock clk -min 50 $data_outputs

# RESETS
# Layout builds the reset trees, so the reset nets are ideal here and the logic
# behind them is timed like data.
set_ideal_network [get_ports {rst_n presetn}]
