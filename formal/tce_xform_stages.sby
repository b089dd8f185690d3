# Engine stages against their delay models: valid bits and tags returned exactly DIST + 1, 3 or 8 cycles later (k-induction, unbounded)
[tasks]
sdf32
sdf16
sdf8
sdf4
sdf2
sdf1
lane_twiddle
cross_twiddle
cross

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
sdf32: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=0 -G DIST=32 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
sdf16: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=0 -G DIST=16 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
sdf8: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=0 -G DIST=8 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
sdf4: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=0 -G DIST=4 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
sdf2: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=0 -G DIST=2 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
sdf1: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=0 -G DIST=1 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
lane_twiddle: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=1 -G DIST=1 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
cross_twiddle: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=2 -G DIST=1 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
cross: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_stage_formal -G KIND=3 -G DIST=1 tce_pkg.sv tce_twiddle_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_w8.sv tce_xform_sdf.sv tce_xform_rotate.sv tce_xform_cross.sv tce_xform_models.sv tce_xform_stage_formal.sv
read_slang --top tce_xform_stage_check tce_pkg.sv tce_xform_pkg.sv tce_formal_start.sv tce_xform_stage_check.sv
prep -top tce_xform_stage_check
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
formal/tce_formal_start.sv
formal/tce_xform_models.sv
formal/tce_xform_stage_formal.sv
formal/tce_xform_stage_check.sv
