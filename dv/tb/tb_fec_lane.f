-F rtl/tme_edc_dfe.f
-F rtl/tme_cdr.f
rtl/tme_gf_pkg.sv
rtl/tme_rsfec_pkg.sv
rtl/tme_rsfec_word_if.sv
rtl/tme_rsfec_synd_if.sv
rtl/tme_rsfec_key_if.sv
rtl/tme_rsfec_result_if.sv
rtl/tme_rsfec_lock_if.sv
rtl/tme_rsfec_status_if.sv
rtl/tme_rsfec_cfg_if.sv
rtl/tme_rsfec_mon_if.sv
rtl/tme_rsfec_align.sv
rtl/tme_rsfec_syndrome.sv
rtl/tme_rsfec_kes_solver.sv
rtl/tme_rsfec_kes.sv
rtl/tme_rsfec_inverse.sv
rtl/tme_rsfec_chien_eval.sv
rtl/tme_rsfec_chien_list.sv
rtl/tme_rsfec_chien.sv
rtl/tme_rsfec_lock.sv
rtl/tme_rsfec_correct.sv
rtl/tme_rsfec_mon.sv
rtl/tme_rsfec_csr.sv
rtl/tme_rsfec.sv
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
dv/checkers/tme_cdr_loop_checker.sv
dv/checkers/tme_cdr_lock_checker.sv
dv/checkers/tme_cdr_csr_checker.sv
dv/checkers/tme_cdr_ted_checker.sv
dv/checkers/tme_cdr_freq_checker.sv
dv/checkers/tme_rsfec_align_checker.sv
dv/checkers/tme_rsfec_syndrome_checker.sv
dv/checkers/tme_rsfec_kes_checker.sv
dv/checkers/tme_rsfec_chien_checker.sv
dv/checkers/tme_rsfec_lock_checker.sv
dv/checkers/tme_rsfec_correct_checker.sv
dv/checkers/tme_rsfec_mon_checker.sv
dv/checkers/tme_rsfec_csr_checker.sv
dv/tb/tme_tb_if.sv
dv/tb/tme_cdr_tb_if.sv
dv/tb/tme_lane_tb_if.sv
dv/tb/tme_rsfec_tb_if.sv
dv/tb/tme_tb_regs_pkg.sv
dv/tb/tme_tb_pkg.sv
dv/tb/tme_cdr_tb_pkg.sv
dv/tb/tme_lane_tb_pkg.sv
dv/tb/tme_rsfec_tb_pkg.sv
dv/tb/tme_fec_lane_tb_pkg.sv
dv/tb/tme_tb_pi_adc.sv
dv/tb/tb_tme_fec_lane.sv
