# Bank progress with the stage figures of the unit proofs: READY or FREE within 18,095 cycles of the packet's end (k-induction, unbounded)
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top tce_bank_chain_formal tce_pkg.sv tce_mem_banks.sv tce_formal_start.sv tce_formal_banks.sv tce_bank_chain_formal.sv
read_slang --top tce_bank_chain_check tce_pkg.sv tce_bank_chain_check.sv
prep -top tce_bank_chain_check

[files]
rtl/tce_pkg.sv
rtl/tce_mem_banks.sv
formal/tce_formal_start.sv
formal/tce_formal_banks.sv
formal/tce_bank_chain_formal.sv
formal/tce_bank_chain_check.sv
