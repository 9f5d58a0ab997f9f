-F rtl/tme_edc_mlse.f
dv/checkers/tme_edc_checker.sv
dv/checkers/tme_ingress_checker.sv
dv/checkers/tme_ffe_checker.sv
dv/checkers/tme_mlse_checker.sv
dv/checkers/tme_mlse_lane_checker.sv
dv/checkers/tme_slicer_start_checker.sv
dv/checkers/tme_mon_csr_checker.sv
dv/checkers/tme_mlse_cover.sv
dv/tb/tme_tb_if.sv
dv/tb/tme_tb_regs_pkg.sv
dv/tb/tme_tb_pkg.sv
dv/tb/tme_tb_tests_pkg.sv
dv/tb/tb_tme_edc.sv
