rtl/common/scv_pkg.sv
rtl/common/scv_frame_pkg.sv
rtl/common/scv_sample_if.sv
rtl/common/scv_sym_if.sv
rtl/common/scv_dd_err_if.sv
rtl/common/scv_doubt_if.sv
rtl/common/scv_ctrl_if.sv
rtl/common/scv_reg_if.sv
rtl/common/scv_sum_tree.sv
rtl/common/scv_ram_1rw.sv
rtl/common/scv_ram_1r1w.sv
rtl/common/scv_saved_state.sv
rtl/common/scv_rate_flush.sv
