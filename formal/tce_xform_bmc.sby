# Engine contract of the sequencer proof at N = 64: whole blocks in order, latency 2 N/8 + 32 (bounded, 64 cycles from reset, not a proof)
[options]
mode bmc
depth 64

[engines]
abc bmc3

[script]
read_slang --ignore-assertions -U SYNTHESIS --top tce_xform tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_reorder.sv tce_xform.sv
read_slang --top tce_xform_formal tce_pkg.sv tce_formal_start.sv tce_xform_formal.sv
prep -top tce_xform_formal
flatten
memory_map
opt -fast
techmap
opt -fast -purge

[files]
rtl/tce_pkg.sv
rtl/tce_twiddle_pkg.sv
rtl/tce_xform_pkg.sv
rtl/tce_rf_2p.sv
rtl/tce_xform_w8.sv
rtl/tce_xform_sdf.sv
rtl/tce_xform_rotate.sv
rtl/tce_xform_cross.sv
rtl/tce_xform_reorder.sv
rtl/tce_xform.sv
formal/tce_formal_start.sv
formal/tce_xform_formal.sv
