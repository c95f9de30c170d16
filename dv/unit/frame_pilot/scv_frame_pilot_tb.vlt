`verilator_config
// Lint waivers for the frame unit testbench wrapper

// The wrapper holds a whole control interface, and the frame unit reads and drives only its own
// modport fields, so the other units' fields stay undriven and unread here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/scv_ctrl_if.sv"
