rtl/pol_demux/scv_pol_demux_pkg.sv
rtl/pol_demux/scv_pol_demux_adder_tree.sv
rtl/pol_demux/scv_pol_demux_fir.sv
rtl/pol_demux/scv_pol_demux_stats.sv
rtl/pol_demux/scv_pol_demux_bpsk.sv
rtl/pol_demux/scv_pol_demux_grad.sv
rtl/pol_demux/scv_pol_demux_update.sv
rtl/pol_demux/scv_pol_demux_detect.sv
rtl/pol_demux/scv_pol_demux_pairing.sv
rtl/pol_demux/scv_pol_demux.sv
