+define+SCV_ADC_PAR=16
-f rtl/common/common.f
-f rtl/ingest/ingest.f
-f rtl/rate_adapter/rate_adapter.f
-f rtl/timing_recovery/timing_recovery.f
-f rtl/pol_demux/pol_demux.f
-f rtl/freq_est/freq_est.f
-f rtl/cpe/cpe.f
-f rtl/frame_pilot/frame_pilot.f
-f rtl/demapper/demapper.f
-f rtl/monitor/monitor.f
-f rtl/supervisor/supervisor.f
-f rtl/regs/regs.f
rtl/scv_top.sv
