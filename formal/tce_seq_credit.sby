# Sequencer noise credit: at most 9 inverse blocks wait for their noise result, every size and configuration, each build (k-induction, unbounded)
[tasks]
default
no_excision
one_bank

[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
default: read_slang -D SYNTHESIS --top tce_seq_credit tce_pkg.sv tce_seq.sv tce_formal_start.sv tce_seq_credit.sv
no_excision: read_slang -D SYNTHESIS --top tce_seq_credit -G EXCISION_EN=0 tce_pkg.sv tce_seq.sv tce_formal_start.sv tce_seq_credit.sv
one_bank: read_slang -D SYNTHESIS --top tce_seq_credit -G NUM_BANKS=1 tce_pkg.sv tce_seq.sv tce_formal_start.sv tce_seq_credit.sv
prep -top tce_seq_credit

[files]
rtl/tce_pkg.sv
rtl/tce_seq.sv
formal/tce_formal_start.sv
formal/tce_seq_credit.sv
