`verilator_config
// The register handshake is shared with the equalizer, whose package also
// holds the equalizer's register map. The decoder takes only the bus widths.
lint_off -rule UNUSEDPARAM -file "*rtl/tme_csr_pkg.sv"
// The latency from the last input bit is a constant for the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/tme_rsfec_pkg.sv" -match "*L_OUT*"
// The checkers start unarmed from a declaration value, because under a random
// start state their own flops would otherwise fire before any reset is seen.
lint_off -rule PROCASSINIT -file "*dv/checkers/tme_rsfec_*_checker.sv"
