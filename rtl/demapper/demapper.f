rtl/demapper/scv_demapper_table_pkg.sv
rtl/demapper/scv_demapper_rank.sv
rtl/demapper/scv_demapper_llr.sv
rtl/demapper/scv_demapper_pack.sv
rtl/demapper/scv_demapper.sv
