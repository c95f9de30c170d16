`verilator_config
// The unit is linted on its own, so the shared package and interfaces carry members that only
// other units drive or read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/*"
lint_off -rule UNDRIVEN -file "*rtl/common/*"
