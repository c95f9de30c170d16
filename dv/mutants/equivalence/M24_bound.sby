# The mean amplitude of the noise estimator never reaches the saturation limit of signal_amplitude
[options]
mode prove
depth 14
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top scv_monitor_noise_harness scv_pkg.sv scv_monitor_noise.sv scv_monitor_noise_bound_checker.sv scv_monitor_noise_bound_bind.sv scv_monitor_noise_harness.sv
prep -top scv_monitor_noise_harness
memory_map -rom-only
opt_clean

[files]
rtl/common/scv_pkg.sv
rtl/monitor/scv_monitor_noise.sv
dv/formal/scv_formal_assert.svh
dv/mutants/equivalence/scv_monitor_noise_bound_checker.sv
dv/mutants/equivalence/scv_monitor_noise_bound_bind.sv
dv/mutants/equivalence/scv_monitor_noise_harness.sv
