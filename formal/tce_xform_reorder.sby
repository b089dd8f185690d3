# Engine reorder buffer against its control model at each size: block output 4 cycles after the last column write, whole, with its tag (k-induction, unbounded)
[tasks]
n64
n128
n256
n512

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
n64: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_reorder_formal -G N_LOG=0 tce_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_reorder.sv tce_xform_models.sv tce_xform_reorder_formal.sv
n128: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_reorder_formal -G N_LOG=1 tce_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_reorder.sv tce_xform_models.sv tce_xform_reorder_formal.sv
n256: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_reorder_formal -G N_LOG=2 tce_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_reorder.sv tce_xform_models.sv tce_xform_reorder_formal.sv
n512: read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_reorder_formal -G N_LOG=3 tce_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_reorder.sv tce_xform_models.sv tce_xform_reorder_formal.sv
read_slang --top tce_xform_reorder_check tce_pkg.sv tce_xform_pkg.sv tce_formal_start.sv tce_formal_check.sv tce_xform_reorder_check.sv
prep -top tce_xform_reorder_check
flatten
memory_map
opt -fast
techmap
opt -fast -purge

[files]
rtl/tce_pkg.sv
rtl/tce_xform_pkg.sv
rtl/tce_rf_2p.sv
rtl/tce_xform_reorder.sv
formal/tce_formal_start.sv
formal/tce_formal_check.sv
formal/tce_xform_models.sv
formal/tce_xform_reorder_formal.sv
formal/tce_xform_reorder_check.sv
