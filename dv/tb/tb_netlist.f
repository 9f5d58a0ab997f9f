rtl/tme_pkg.sv
dv/tb/tme_regfile_models.sv
dv/tb/tme_edc_netlist_shell.sv
dv/checkers/tme_edc_checker.sv
dv/tb/tme_tb_if.sv
dv/tb/tme_tb_regs_pkg.sv
dv/tb/tme_tb_pkg.sv
dv/tb/tme_tb_tests_pkg.sv
dv/tb/tb_tme_edc.sv
