# Sequencer progress lemmas with refill, engine and tapdet as contracts, N = 64, 1x1 and 2x2
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top tce_mem_banks tce_pkg.sv tce_mem_banks.sv
read_slang -D SYNTHESIS --top tce_seq_formal tce_pkg.sv tce_seq.sv tce_formal_start.sv tce_formal_banks.sv tce_seq_formal.sv
prep -top tce_seq_formal

[files]
rtl/tce_pkg.sv
rtl/tce_mem_banks.sv
rtl/tce_seq.sv
formal/tce_formal_start.sv
formal/tce_formal_banks.sv
formal/tce_seq_formal.sv
