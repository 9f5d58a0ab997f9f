# 531.25 MHz line clock, times in ps
create_clock -name clk -period 1882 [get_ports clk]

set data_inputs [get_ports {rst_n presetn adc_data* adc_valid paddr* psel penable pwrite pwdata* pstrb* pprot*}]
set data_outputs [get_ports {rx_bits* rx_valid prdata* pready pslverr los irq obs_early_valid obs_early_samples* obs_valid obs_samples* obs_decisions* obs_pam4}]

set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 500 $data_outputs
set_output_delay -clock clk -min 50 $data_outputs

# RESETS
# Layout builds the reset trees, so the reset nets are ideal here and the logic
# behind them is timed like data.
set_ideal_network [get_ports {rst_n presetn}]
