dv/tb/tme_cdr_netlist_shell.sv
dv/tb/tme_cdr_tb_if.sv
dv/tb/tme_cdr_tb_pkg.sv
dv/tb/tme_cdr_tb_tests_pkg.sv
dv/tb/tb_tme_cdr.sv
