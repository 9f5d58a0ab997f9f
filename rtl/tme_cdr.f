tme_cdr_pkg.sv
tme_cdr_cfg_if.sv
tme_cdr_sums_if.sv
tme_cdr_state_if.sv
tme_cdr_slicer.sv
tme_cdr_tree.sv
tme_cdr_ted.sv
tme_cdr_freq.sv
tme_cdr_lock.sv
tme_cdr_loop.sv
tme_cdr_csr.sv
tme_cdr.sv
