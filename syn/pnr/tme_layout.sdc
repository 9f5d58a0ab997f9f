# 531.25 MHz line clock, times in ps
create_clock -name clk -period 1882 [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# INPUT DELAYS
# Every input is launched by a register of the neighbouring unit. Late: 60 ps
# from clock to output at the slow corner and 340 ps of wire and repeaters
# between the two blocks. Early: 25 ps from clock to output at the fast corner
# with the blocks abutting.
set_input_delay -clock clk -max 400 $data_inputs
set_input_delay -clock clk -min 25 $data_inputs

# OUTPUT DELAYS
# Every output is captured by a register of the neighbouring unit. Late: the
# same 340 ps of wire and a setup time of 60 ps. Early: a hold time of 25 ps
# less 15 ps of the shortest wire, so an output may change 10 ps after the edge.
set_output_delay -clock clk -max 400 $data_outputs
set_output_delay -clock clk -min -10 $data_outputs

# RESETS
# The resets have no buffer tree until placement repairs their fanout, so they
# are left untimed until then, and a hook takes this exception back before the
# clock tree is built.
set_false_path -from [get_ports -quiet {*rst_n *presetn}]
