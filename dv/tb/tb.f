-F rtl/tme_edc_dfe.f
dv/checkers/tme_edc_checker.sv
dv/checkers/tme_ingress_checker.sv
dv/checkers/tme_ffe_checker.sv
dv/checkers/tme_dfe_checker.sv
dv/checkers/tme_slicer_checker.sv
dv/checkers/tme_slicer_level_checker.sv
dv/checkers/tme_slicer_start_checker.sv
dv/checkers/tme_adapt_checker.sv
dv/checkers/tme_adapt_precond_checker.sv
dv/checkers/tme_mon_csr_checker.sv
dv/checkers/tme_edc_cover.sv
dv/tb/tme_tb_if.sv
dv/tb/tme_tb_regs_pkg.sv
dv/tb/tme_tb_pkg.sv
dv/tb/tme_tb_tests_pkg.sv
dv/tb/tb_tme_edc.sv
