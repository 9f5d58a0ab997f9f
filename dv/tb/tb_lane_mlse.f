-F rtl/tme_edc_mlse.f
-F rtl/tme_cdr.f
dv/checkers/tme_edc_checker.sv
dv/checkers/tme_ingress_checker.sv
dv/checkers/tme_ffe_checker.sv
dv/checkers/tme_mlse_checker.sv
dv/checkers/tme_mlse_lane_checker.sv
dv/checkers/tme_slicer_start_checker.sv
dv/checkers/tme_mon_csr_checker.sv
dv/checkers/tme_cdr_loop_checker.sv
dv/checkers/tme_cdr_lock_checker.sv
dv/checkers/tme_cdr_csr_checker.sv
dv/checkers/tme_cdr_ted_checker.sv
dv/checkers/tme_cdr_freq_checker.sv
dv/tb/tme_tb_if.sv
dv/tb/tme_cdr_tb_if.sv
dv/tb/tme_lane_tb_if.sv
dv/tb/tme_tb_regs_pkg.sv
dv/tb/tme_tb_pkg.sv
dv/tb/tme_cdr_tb_pkg.sv
dv/tb/tme_lane_tb_pkg.sv
dv/tb/tme_tb_pi_adc.sv
dv/tb/tb_tme_lane.sv
