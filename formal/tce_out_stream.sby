# Output stream of tce_out: transport, flow, fair progress and bank pulses, assuming the lemmas (k-induction, unbounded)
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top tce_mem_banks -G NUM_BANKS=2 tce_pkg.sv tce_mem_banks.sv
read_slang -D SYNTHESIS --top tce_out_formal -G NUM_BANKS=2 -G PROVE=0 -G CHECK_ORDER=0 -G CHECK_STREAM=1 tce_pkg.sv tce_tb_convert_pkg.sv tce_out.sv tce_formal_start.sv tce_formal_banks.sv tce_out_formal.sv
prep -top tce_out_formal

[files]
rtl/tce_pkg.sv
dv/tb/tce_tb_convert_pkg.sv
rtl/tce_out.sv
rtl/tce_mem_banks.sv
formal/tce_formal_start.sv
formal/tce_formal_banks.sv
formal/tce_out_formal.sv
