rtl/supervisor/scv_supervisor_los.sv
rtl/supervisor/scv_supervisor.sv
