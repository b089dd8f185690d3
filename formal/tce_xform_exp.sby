# Block exponent of tce_xform: the output exponent formula and its ranges (k-induction, unbounded)
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -U SYNTHESIS --top tce_xform_exp_formal tce_pkg.sv tce_xform_pkg.sv tce_rf_2p.sv tce_xform_reorder.sv tce_xform_exp_formal.sv
read_slang --top tce_xform_exp_check tce_pkg.sv tce_xform_pkg.sv tce_xform_exp_check.sv
prep -top tce_xform_exp_check

[files]
rtl/tce_pkg.sv
rtl/tce_xform_pkg.sv
rtl/tce_rf_2p.sv
rtl/tce_xform_reorder.sv
formal/tce_xform_exp_formal.sv
formal/tce_xform_exp_check.sv
