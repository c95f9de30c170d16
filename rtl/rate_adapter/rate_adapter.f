rtl/rate_adapter/scv_rate_adapter_pkg.sv
rtl/rate_adapter/scv_rate_adapter_power.sv
rtl/rate_adapter/scv_rate_adapter_agc.sv
rtl/rate_adapter/scv_rate_adapter_gain.sv
rtl/rate_adapter/scv_rate_adapter_halfband.sv
rtl/rate_adapter/scv_rate_adapter_assembler.sv
rtl/rate_adapter/scv_rate_adapter.sv
