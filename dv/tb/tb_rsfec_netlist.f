rtl/tme_gf_pkg.sv
rtl/tme_rsfec_pkg.sv
dv/tb/tme_regfile_models.sv
dv/tb/tme_rsfec_netlist_shell.sv
dv/tb/tme_rsfec_tb_if.sv
dv/tb/tme_rsfec_tb_pkg.sv
dv/tb/tme_rsfec_tb_tests_pkg.sv
dv/tb/tb_tme_rsfec.sv
