rtl/cpe/scv_cpe_atan_rom.sv
rtl/cpe/scv_cpe_sine_rom.sv
rtl/cpe/scv_cpe_cell.sv
rtl/cpe/scv_cpe_delay.sv
rtl/cpe/scv_cpe_valid_delay.sv
rtl/cpe/scv_cpe_angle.sv
rtl/cpe/scv_cpe_tree.sv
rtl/cpe/scv_cpe_hold.sv
rtl/cpe/scv_cpe_unwrap.sv
rtl/cpe/scv_cpe_excursion.sv
rtl/cpe/scv_cpe_lean.sv
rtl/cpe/scv_cpe_phasor_part.sv
rtl/cpe/scv_cpe_phasor.sv
rtl/cpe/scv_cpe_dd_err.sv
rtl/cpe/scv_cpe.sv
