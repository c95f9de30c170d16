rtl/supervisor/scv_supervisor_los.sv
rtl/supervisor/scv_supervisor_saved.sv
rtl/supervisor/scv_supervisor_slip_rate.sv
rtl/supervisor/scv_supervisor.sv
