rtl/tme_pkg.sv
rtl/tme_mlse_pkg.sv
rtl/tme_cfg_if.sv
rtl/tme_word_if.sv
rtl/tme_decision_if.sv
rtl/tme_table_if.sv
rtl/tme_ram_1r1w.sv
rtl/tme_mlse_metric.sv
rtl/tme_mlse_acs.sv
rtl/tme_mlse_lane.sv
rtl/tme_mlse_bank.sv
rtl/tme_mlse_launch.sv
rtl/tme_mlse_output.sv
rtl/tme_mlse.sv
dv/lint/tme_mlse_flat.sv
