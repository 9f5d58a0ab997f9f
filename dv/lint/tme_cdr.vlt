`verilator_config
// The settings interface names its override bit as the register field does.
lint_off -rule SYMRSVDWORD -file "*rtl/tme_cdr_cfg_if.sv" -match "*override*"
// The loop latency is a constant for the testbench and the checkers.
lint_off -rule UNUSEDPARAM -file "*rtl/tme_cdr_pkg.sv" -match "*LOOP_LATENCY*"
