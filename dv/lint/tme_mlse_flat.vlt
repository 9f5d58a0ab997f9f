`verilator_config
// The shell drives the configuration from a few ports, so the other fields of
// the shared package and of the configuration interface have no reader here.
lint_off -rule UNUSEDPARAM -file "*rtl/tme_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tme_cfg_if.sv"
