# Bank ownership and progress of tce_mem_banks, two banks
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions --top tce_mem_banks tce_pkg.sv tce_mem_banks.sv
read_slang --top tce_mem_banks_formal tce_pkg.sv tce_formal_start.sv tce_formal_banks.sv tce_mem_banks_formal.sv
prep -top tce_mem_banks_formal

[files]
rtl/tce_pkg.sv
rtl/tce_mem_banks.sv
formal/tce_formal_start.sv
formal/tce_formal_banks.sv
formal/tce_mem_banks_formal.sv
