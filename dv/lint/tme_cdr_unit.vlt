`verilator_config
// A shell drives only the settings and state that its unit reads, so the other
// fields of the interfaces and of the package have no driver or reader there.
lint_off -rule UNDRIVEN -file "*rtl/tme_cdr_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tme_cdr_cfg_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/tme_cdr_state_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tme_cdr_state_if.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/tme_cdr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tme_cdr_sums_if.sv"
