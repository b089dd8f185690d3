rtl/tce_pkg.sv
-f rtl/tce_tapdet.f
dv/tb/tce_tb_pkg.sv
dv/tb/tce_tb_clock.sv
dv/tb/tce_tb_tally.sv
dv/tb/tb_tapdet.sv
