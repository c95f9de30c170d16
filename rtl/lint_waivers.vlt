`verilator_config
// Lint waivers for the shipped builds, each with its reason

// The symbol interface has phase and decision fields that only the carrier path fills, so the
// instances ahead of it leave them unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_sym_if.sv" -match "*'phase'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_sym_if.sv" -match "*'decision'*"

// The supervisor reads the loss-of-signal and slip-rate fields from its own active configuration,
// so the units' copy of them has no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_ctrl_if.sv" -match "*'cfg'*"

// The package also holds the latency budgets and frame constants that the models and the
// testbenches read, so some of them have no reader in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/common/scv_pkg.sv"
