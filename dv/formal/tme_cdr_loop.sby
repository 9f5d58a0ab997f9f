[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top tme_cdr_loop_formal tme_cdr_pkg.sv tme_cdr_cfg_if.sv tme_cdr_sums_if.sv tme_cdr_state_if.sv tme_cdr_loop.sv tme_cdr_loop_formal.sv
prep -top tme_cdr_loop_formal
flatten

[files]
../../rtl/tme_cdr_pkg.sv
../../rtl/tme_cdr_cfg_if.sv
../../rtl/tme_cdr_sums_if.sv
../../rtl/tme_cdr_state_if.sv
../../rtl/tme_cdr_loop.sv
tme_cdr_loop_formal.sv
