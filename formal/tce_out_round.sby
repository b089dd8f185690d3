# Output samples of tce_out up to the round stage: stored samples of each beat's place, and their output conversion for every exponent and OUT_SCALE (k-induction, unbounded)
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top tce_mem_banks -G NUM_BANKS=2 tce_pkg.sv tce_mem_banks.sv
read_slang -D SYNTHESIS --top tce_out_formal -G NUM_BANKS=2 -G PROVE=5 -G CHECK_ORDER=0 -G CHECK_STREAM=0 tce_pkg.sv tce_tb_convert_pkg.sv tce_out.sv tce_formal_start.sv tce_formal_banks.sv tce_out_formal.sv
prep -top tce_out_formal

[files]
rtl/tce_pkg.sv
dv/tb/tce_tb_convert_pkg.sv
rtl/tce_out.sv
rtl/tce_mem_banks.sv
formal/tce_formal_start.sv
formal/tce_formal_banks.sv
formal/tce_out_formal.sv
