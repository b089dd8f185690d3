# Scan bound of tce_ingest_detect: done exactly Nrx (2 N/8 + 2) + 14 cycles after the start (k-induction, unbounded)
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top tce_ingest_detect_formal tce_pkg.sv tce_ingest_detect_pkg.sv tce_ingest_detect_near.sv tce_ingest_detect.sv tce_formal_start.sv tce_ingest_detect_formal.sv
prep -top tce_ingest_detect_formal

[files]
rtl/tce_pkg.sv
rtl/tce_ingest_detect_pkg.sv
rtl/tce_ingest_detect_near.sv
rtl/tce_ingest_detect.sv
formal/tce_formal_start.sv
formal/tce_ingest_detect_formal.sv
