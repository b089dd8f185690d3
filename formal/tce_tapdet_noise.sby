# Tapdet contract of the sequencer proof: one noise result per inverse block, in order, gap under 32 cycles (k-induction, unbounded)
[options]
mode prove
depth 22

[engines]
smtbmc --basecase yices
smtbmc --induction bitwuzla

[script]
read_slang -D SYNTHESIS -D CHECK_NOISE --top tce_tapdet_formal tce_pkg.sv tce_tapdet_div.sv tce_tapdet_noise.sv tce_tapdet_antenna.sv tce_tapdet.sv tce_formal_start.sv tce_tapdet_formal.sv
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
