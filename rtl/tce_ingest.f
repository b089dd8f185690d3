rtl/tce_ingest_cover.sv
rtl/tce_ingest_ls.sv
rtl/tce_ingest_detect_pkg.sv
rtl/tce_ingest_detect_near.sv
rtl/tce_ingest_detect.sv
rtl/tce_ingest.sv
