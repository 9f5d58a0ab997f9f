rtl/tme_pkg.sv
dv/tb/tme_regfile_models.sv
dv/tb/tme_edc_netlist_shell.sv
dv/tb/tme_cdr_netlist_shell.sv
dv/checkers/tme_edc_checker.sv
dv/tb/tme_tb_if.sv
dv/tb/tme_cdr_tb_if.sv
dv/tb/tme_lane_tb_if.sv
dv/tb/tme_tb_regs_pkg.sv
dv/tb/tme_tb_pkg.sv
dv/tb/tme_cdr_tb_pkg.sv
dv/tb/tme_lane_tb_pkg.sv
dv/tb/tme_tb_pi_adc.sv
dv/tb/tb_tme_lane.sv
