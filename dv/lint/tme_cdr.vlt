`verilator_config
// The settings interface names its override bit as the register field does.
lint_off -rule SYMRSVDWORD -file "*rtl/tme_cdr_cfg_if.sv" -match "*override*"
// The cycles of the sums and of the code are constants for the testbench and the checkers.
lint_off -rule UNUSEDPARAM -file "*rtl/tme_cdr_pkg.sv" -match "*AT_SUMS*"
lint_off -rule UNUSEDPARAM -file "*rtl/tme_cdr_pkg.sv" -match "*LOOP_LATENCY*"
// The checkers start unarmed from a declaration value, because under a random
// start state their own flops would otherwise fire before any reset is seen.
lint_off -rule PROCASSINIT -file "*dv/checkers/tme_cdr_*_checker.sv"
