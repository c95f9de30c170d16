`verilator_config
// Lint waivers for the shipped builds, each with its reason

// The symbol interface has phase and decision fields that only the carrier path fills, so the
// instances ahead of it leave them unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_sym_if.sv" -match "*'phase'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_sym_if.sv" -match "*'decision'*"

// Loss-of-signal fields, differential decoding, warm start and the FFT start belong to logic of
// the next release. They are in the shared structs now so that the register map stays fixed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_ctrl_if.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_ctrl_if.sv" -match "*'ctrl'*"

// The package also holds the latency budgets and frame constants that the models and the
// testbenches read, so some of them have no reader in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/common/scv_pkg.sv"

// The monitor counts pilot errors from pilot_error_count. The one-bit pilot flags and the pilot
// totals have no reader until the status has a pilot-count field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_ctrl_if.sv" -match "*'pilot_event'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_ctrl_if.sv" -match "*'pilot_error'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_ctrl_if.sv" -match "*'pilot_count'*"
