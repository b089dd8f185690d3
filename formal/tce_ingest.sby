# Progress and bank pulses of tce_ingest against the bank state machine, two banks (pdr, unbounded)
[options]
mode prove

[engines]
abc dc2; scorr; pdr

[script]
read_slang --ignore-assertions --top tce_ingest -G NUM_BANKS=2 tce_pkg.sv tce_ingest_cover.sv tce_ingest_ls.sv tce_ingest_detect_pkg.sv tce_ingest_detect_near.sv tce_ingest_detect.sv tce_ingest.sv
read_slang --ignore-assertions --top tce_mem_banks -G NUM_BANKS=2 tce_pkg.sv tce_mem_banks.sv
read_slang --top tce_ingest_formal -G NUM_BANKS=2 tce_pkg.sv tce_formal_start.sv tce_formal_banks.sv tce_ingest_formal.sv
prep -top tce_ingest_formal

[files]
rtl/tce_pkg.sv
rtl/tce_ingest_cover.sv
rtl/tce_ingest_ls.sv
rtl/tce_ingest_detect_pkg.sv
rtl/tce_ingest_detect_near.sv
rtl/tce_ingest_detect.sv
rtl/tce_ingest.sv
rtl/tce_mem_banks.sv
formal/tce_formal_start.sv
formal/tce_formal_banks.sv
formal/tce_ingest_formal.sv
