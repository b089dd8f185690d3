-f rtl/tce_top.f
+incdir+dv/tb
dv/tb/tce_tb_pkg.sv
dv/tb/tce_tb_clock.sv
dv/tb/tce_tb_convert_pkg.sv
dv/tb/tce_tb_source.sv
dv/tb/tce_tb_sink.sv
dv/tb/tce_tb_apb.sv
dv/tb/tce_tb_scoreboard.sv
dv/tb/tce_tb_sva.sv
dv/tb/tce_tb_progress.sv
dv/tb/tce_tb_out_convert.sv
dv/tb/tce_tb_xform_exp.sv
dv/tb/tce_tb_refill_exp.sv
dv/tb/tce_tb_ingest_max.sv
dv/tb/tce_tb_credit.sv
dv/tb/tb_top.sv
