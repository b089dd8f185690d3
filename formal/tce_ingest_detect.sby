# Scan bound of tce_ingest_detect: done exactly Nrx (2 N/8 + 2) + 14 cycles after the start (pdr, unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions --top tce_ingest_detect tce_pkg.sv tce_ingest_detect.sv
read_slang --top tce_ingest_detect_formal tce_pkg.sv tce_ingest_detect_formal.sv
prep -top tce_ingest_detect_formal

[files]
rtl/tce_pkg.sv
rtl/tce_ingest_detect.sv
formal/tce_ingest_detect_formal.sv
