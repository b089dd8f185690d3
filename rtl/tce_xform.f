rtl/tce_twiddle_pkg.sv
rtl/tce_xform_pkg.sv
rtl/tce_xform_w8.sv
rtl/tce_xform_rotate.sv
rtl/tce_xform_sdf.sv
rtl/tce_xform_cross.sv
rtl/tce_xform_reorder.sv
rtl/tce_xform.sv
