tme_gf_pkg.sv
tme_rsfec_pkg.sv
tme_csr_pkg.sv
tme_rsfec_word_if.sv
tme_rsfec_synd_if.sv
tme_rsfec_key_if.sv
tme_rsfec_result_if.sv
tme_rsfec_lock_if.sv
tme_rsfec_status_if.sv
tme_rsfec_cfg_if.sv
tme_rsfec_mon_if.sv
tme_ram_1r1w.sv
tme_csr_apb.sv
tme_rsfec_align.sv
tme_rsfec_syndrome.sv
tme_rsfec_kes_solver.sv
tme_rsfec_kes.sv
tme_rsfec_inverse.sv
tme_rsfec_chien_eval.sv
tme_rsfec_chien_list.sv
tme_rsfec_chien.sv
tme_rsfec_lock.sv
tme_rsfec_correct.sv
tme_rsfec_mon.sv
tme_rsfec_csr.sv
tme_rsfec.sv
