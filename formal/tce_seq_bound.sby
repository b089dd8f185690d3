# Sequencer PROCESS bound by k-induction, assuming the properties of tce_seq.sby
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top tce_mem_banks tce_pkg.sv tce_mem_banks.sv
read_slang -D SYNTHESIS -D TCE_SEQ_BOUND --top tce_seq_formal tce_pkg.sv tce_seq.sv tce_formal_start.sv tce_formal_banks.sv tce_seq_formal.sv
prep -top tce_seq_formal

[files]
rtl/tce_pkg.sv
rtl/tce_mem_banks.sv
rtl/tce_seq.sv
formal/tce_formal_start.sv
formal/tce_formal_banks.sv
formal/tce_seq_formal.sv
