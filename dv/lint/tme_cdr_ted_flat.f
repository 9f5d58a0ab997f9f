rtl/tme_cdr_pkg.sv
rtl/tme_cdr_cfg_if.sv
rtl/tme_cdr_state_if.sv
rtl/tme_cdr_sums_if.sv
rtl/tme_cdr_slicer.sv
rtl/tme_cdr_tree.sv
rtl/tme_cdr_ted.sv
dv/lint/tme_cdr_ted_flat.sv
