rtl/tce_pkg.sv
rtl/tce_rf_2p.sv
-f rtl/tce_xform.f
dv/tb/tce_tb_pkg.sv
dv/tb/tce_tb_clock.sv
dv/tb/tce_tb_tally.sv
dv/tb/tb_xform.sv
