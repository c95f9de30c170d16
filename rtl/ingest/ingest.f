rtl/ingest/scv_ingest_deskew.sv
rtl/ingest/scv_ingest_dc.sv
rtl/ingest/scv_ingest_orthogonalize.sv
rtl/ingest/scv_ingest_clip_count.sv
rtl/ingest/scv_ingest.sv
