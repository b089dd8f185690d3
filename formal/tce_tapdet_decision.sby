# Tapdet contract of the sequencer proof: one decision per inverse block, exactly 8 cycles after its last word (pdr, unbounded)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions --top tce_tapdet tce_pkg.sv tce_tapdet_div.sv tce_tapdet_noise.sv tce_tapdet_antenna.sv tce_tapdet.sv
read_slang -D CHECK_DECISION --top tce_tapdet_formal tce_pkg.sv tce_formal_start.sv tce_tapdet_formal.sv
prep -top tce_tapdet_formal
flatten
memory_map
opt -fast
techmap
opt -fast -purge

[files]
rtl/tce_pkg.sv
rtl/tce_tapdet_div.sv
rtl/tce_tapdet_noise.sv
rtl/tce_tapdet_antenna.sv
rtl/tce_tapdet.sv
formal/tce_formal_start.sv
formal/tce_tapdet_formal.sv
