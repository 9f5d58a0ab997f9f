[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -G P=8 --top tme_cdr_slew_formal tme_cdr_pkg.sv tme_cdr_cfg_if.sv tme_cdr_sums_if.sv tme_cdr_state_if.sv tme_cdr_slicer.sv tme_cdr_tree.sv tme_cdr_ted.sv tme_cdr_freq.sv tme_cdr_lock.sv tme_cdr_loop.sv tme_cdr_csr.sv tme_cdr.sv tme_cdr_slew_formal.sv
prep -top tme_cdr_slew_formal
flatten

[files]
../../rtl/tme_cdr_pkg.sv
../../rtl/tme_cdr_cfg_if.sv
../../rtl/tme_cdr_sums_if.sv
../../rtl/tme_cdr_state_if.sv
../../rtl/tme_cdr_slicer.sv
../../rtl/tme_cdr_tree.sv
../../rtl/tme_cdr_ted.sv
../../rtl/tme_cdr_freq.sv
../../rtl/tme_cdr_lock.sv
../../rtl/tme_cdr_loop.sv
../../rtl/tme_cdr_csr.sv
../../rtl/tme_cdr.sv
tme_cdr_slew_formal.sv
