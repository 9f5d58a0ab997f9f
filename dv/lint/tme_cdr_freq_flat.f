rtl/tme_cdr_pkg.sv
rtl/tme_cdr_cfg_if.sv
rtl/tme_cdr_state_if.sv
rtl/tme_cdr_sums_if.sv
rtl/tme_cdr_freq.sv
dv/lint/tme_cdr_freq_flat.sv
