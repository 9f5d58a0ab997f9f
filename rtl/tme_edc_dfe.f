tme_pkg.sv
tme_cfg_if.sv
tme_word_if.sv
tme_decision_if.sv
tme_error_if.sv
tme_coef_if.sv
tme_level_if.sv
tme_thr_if.sv
tme_ram_1r1w.sv
tme_ingress.sv
tme_ffe.sv
tme_dfe_prefix.sv
tme_dfe.sv
tme_slicer.sv
tme_adapt_error.sv
tme_adapt_regressor.sv
tme_adapt_gradient.sv
tme_adapt_ffe_acc.sv
tme_adapt_level.sv
tme_adapt.sv
tme_mon_csr.sv
tme_edc.sv
