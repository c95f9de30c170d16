rtl/regs/scv_regs.sv
