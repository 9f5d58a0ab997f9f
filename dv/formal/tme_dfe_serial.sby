[tasks]
prove

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top tme_dfe_formal tme_pkg.sv tme_cfg_if.sv tme_word_if.sv tme_level_if.sv tme_thr_if.sv tme_decision_if.sv tme_dfe_prefix.sv tme_dfe.sv tme_dfe_formal.sv
prep -top tme_dfe_formal
flatten
cutpoint w:u_dfe.reload_feedback w:u_dfe.publish_feedback

[files]
../../rtl/tme_pkg.sv
../../rtl/tme_cfg_if.sv
../../rtl/tme_word_if.sv
../../rtl/tme_level_if.sv
../../rtl/tme_thr_if.sv
../../rtl/tme_decision_if.sv
../../rtl/tme_dfe_prefix.sv
../../rtl/tme_dfe.sv
tme_dfe_formal.sv
