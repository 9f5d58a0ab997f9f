-F rtl/tme_rsfec.f
dv/checkers/tme_rsfec_align_checker.sv
dv/checkers/tme_rsfec_syndrome_checker.sv
dv/checkers/tme_rsfec_kes_checker.sv
dv/checkers/tme_rsfec_chien_checker.sv
dv/checkers/tme_rsfec_lock_checker.sv
dv/checkers/tme_rsfec_correct_checker.sv
dv/checkers/tme_rsfec_mon_checker.sv
dv/checkers/tme_rsfec_csr_checker.sv
dv/checkers/tme_rsfec_cover.sv
dv/tb/tme_rsfec_tb_if.sv
dv/tb/tme_rsfec_tb_pkg.sv
dv/tb/tme_rsfec_tb_tests_pkg.sv
dv/tb/tb_tme_rsfec.sv
