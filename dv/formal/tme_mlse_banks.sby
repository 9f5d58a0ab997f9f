[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 15
prove: mode prove
prove: depth 14

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang --top tme_mlse_formal -G MLSE_BLOCK=2 tme_pkg.sv tme_mlse_pkg.sv tme_cfg_if.sv tme_word_if.sv tme_table_if.sv tme_decision_if.sv tme_ram_1r1w.sv tme_mlse_bank.sv tme_mlse_launch.sv tme_mlse_lane.sv tme_mlse_output.sv tme_mlse.sv tme_mlse_metric_abstract.sv tme_mlse_acs_abstract.sv tme_mlse_formal.sv
prove: read_slang --top tme_mlse_formal tme_pkg.sv tme_mlse_pkg.sv tme_cfg_if.sv tme_word_if.sv tme_table_if.sv tme_decision_if.sv tme_ram_1r1w.sv tme_mlse_bank.sv tme_mlse_launch.sv tme_mlse_lane.sv tme_mlse_output.sv tme_mlse.sv tme_mlse_metric_abstract.sv tme_mlse_acs_abstract.sv tme_mlse_formal.sv
prep -top tme_mlse_formal
flatten
opt_clean -purge

[files]
../../rtl/tme_pkg.sv
../../rtl/tme_mlse_pkg.sv
../../rtl/tme_cfg_if.sv
../../rtl/tme_word_if.sv
../../rtl/tme_table_if.sv
../../rtl/tme_decision_if.sv
../../rtl/tme_ram_1r1w.sv
../../rtl/tme_mlse_bank.sv
../../rtl/tme_mlse_launch.sv
../../rtl/tme_mlse_lane.sv
../../rtl/tme_mlse_output.sv
../../rtl/tme_mlse.sv
tme_mlse_metric_abstract.sv
tme_mlse_acs_abstract.sv
tme_mlse_formal.sv
