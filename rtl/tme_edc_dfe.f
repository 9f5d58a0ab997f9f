tme_pkg.sv
tme_csr_pkg.sv
tme_cfg_if.sv
tme_word_if.sv
tme_decision_if.sv
tme_error_if.sv
tme_coef_if.sv
tme_level_if.sv
tme_table_if.sv
tme_thr_if.sv
tme_train_if.sv
tme_mon_if.sv
tme_hist_if.sv
tme_ram_1r1w.sv
tme_ingress.sv
tme_ingress_level.sv
tme_ffe_tree.sv
tme_ffe.sv
tme_dfe_prefix.sv
tme_dfe.sv
tme_slicer_sum_tree.sv
tme_slicer_histogram.sv
tme_slicer_search.sv
tme_slicer_centre.sv
tme_slicer_atc.sv
tme_slicer_prbs_first.sv
tme_slicer_train.sv
tme_slicer_pseudo.sv
tme_slicer_start.sv
tme_slicer.sv
tme_adapt_precond_divide.sv
tme_adapt_precond_solve.sv
tme_adapt_precond.sv
tme_adapt_error.sv
tme_adapt_regressor.sv
tme_adapt_gradient.sv
tme_adapt_ffe_acc.sv
tme_adapt_level.sv
tme_adapt_search.sv
tme_adapt_gear.sv
tme_adapt_table.sv
tme_adapt_search_table.sv
tme_adapt.sv
tme_csr_apb.sv
tme_csr_regs.sv
tme_csr_commit.sv
tme_csr_snapshot.sv
tme_csr_irq.sv
tme_mon_snr.sv
tme_mon_csr.sv
tme_edc.sv
