# Antenna maximum A(r) of tce_ingest at most 2048 in every bank record (k-induction, unbounded)
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top tce_ingest -G NUM_BANKS=2 tce_pkg.sv tce_ingest_cover.sv tce_ingest_ls.sv tce_ingest_detect_pkg.sv tce_ingest_detect_near.sv tce_ingest_detect.sv tce_ingest.sv
read_slang --top tce_ingest_max_formal -G NUM_BANKS=2 tce_pkg.sv tce_formal_start.sv tce_ingest_max_formal.sv
prep -top tce_ingest_max_formal

[files]
rtl/tce_pkg.sv
rtl/tce_ingest_cover.sv
rtl/tce_ingest_ls.sv
rtl/tce_ingest_detect_pkg.sv
rtl/tce_ingest_detect_near.sv
rtl/tce_ingest_detect.sv
rtl/tce_ingest.sv
formal/tce_formal_start.sv
formal/tce_ingest_max_formal.sv
