# Counters and status bits of tce_csr from any start value: saturation, clear against event (k-induction, unbounded)
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top tce_csr_counters_formal tce_pkg.sv tce_csr.sv tce_csr_counters_formal.sv
prep -top tce_csr_counters_formal

[files]
rtl/tce_pkg.sv
rtl/tce_csr.sv
formal/tce_csr_counters_formal.sv
